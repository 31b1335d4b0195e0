// Read path of one client: burst splitting, credits and realignment of read data.
module hbv_dma_rd #(
    parameter type                  rd_req_t  = hbv_pkg::hbv_rd_req_t,
    parameter type                  rd_beat_t = hbv_pkg::hbv_rd_beat_t,
    parameter int unsigned          MaxReads  = hbv_pkg::AXI_MAX_READS,
    parameter hbv_pkg::hbv_client_e Client    = hbv_pkg::CLIENT_PARSE
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  rd_req_t req_i,

    input logic                      flush_valid_i,
    input logic [hbv_pkg::CTX_W-1:0] flush_ctx_i,

    output logic                           burst_valid_o,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] burst_addr_o,
    output logic [ hbv_pkg::AXI_LEN_W-1:0] burst_len_o,
    input  logic                           burst_issue_i,

    input logic                           r_valid_i,
    input logic [hbv_pkg::AXI_DATA_W-1:0] r_data_i,
    input logic                           r_err_i,
    input logic                           r_last_i,

    output logic     beat_valid_o,
    output rd_beat_t beat_o,
    input  logic     credit_i,

    output logic                      fail_valid_o,
    output logic [hbv_pkg::CTX_W-1:0] fail_ctx_o,
    output logic [hbv_pkg::GEN_W-1:0] fail_gen_o,

    output logic [hbv_pkg::MAX_CONTEXTS-1:0] busy_o
);

  import hbv_pkg::*;

  // The ring client has no context, so it takes no flush and charges no job.
  localparam logic Flushable = Client != CLIENT_RING;
  localparam int unsigned MaxBeats = 8;  // one burst never needs more than RD_CREDITS
  localparam int unsigned Depth = MaxReads;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BeatW = 4;  // beats of one burst, 1..8
  localparam int unsigned RemW = 9;  // AXI beats of one request, up to 257
  localparam int unsigned CreditW = 5;
  localparam int unsigned BytesW = 5;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [GEN_W-1:0]  gen;
    logic [BeatW-1:0]  beats;
    logic              first;       // holds the first beat of the request
    logic              last;        // holds the last beat of the request
    logic [3:0]        offset;
    logic              split_end;   // the last beat completes two client beats
    logic [BytesW-1:0] last_bytes;
    logic              drop;
  } burst_t;

  // REQUEST REGISTER
  logic    pend_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rd_req_t pend_q;  // the client field repeats the port
  /* verilator lint_on UNUSEDSIGNAL */
  logic    act_valid_q;
  logic    act_load;
  logic    pend_flushed;

  assign req_ready_o  = !pend_valid_q;
  assign pend_flushed = Flushable && flush_valid_i && (pend_q.ctx == flush_ctx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else if (req_valid_i && req_ready_o) begin
      pend_valid_q <= 1'b1;
    end else if (act_load || pend_flushed) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) pend_q <= req_i;
  end

  // ACTIVE REQUEST
  logic [     CTX_W-1:0] act_ctx_q;
  logic [     GEN_W-1:0] act_gen_q;
  logic [AXI_ADDR_W-5:0] act_addr_q;  // 16-byte beat address
  logic [      RemW-1:0] act_rem_q;
  logic                  act_first_q;
  logic [           3:0] act_offset_q;
  logic                  act_split_q;
  logic [    BytesW-1:0] act_last_bytes_q;

  logic [          12:0] pend_len;
  logic [           3:0] pend_offset;
  logic [      RemW-1:0] pend_axi_beats;
  logic [      RemW-1:0] pend_client_beats;

  assign pend_len          = pend_q.len[12:0];
  assign pend_offset       = pend_q.addr[3:0];
  assign pend_axi_beats    = RemW'((14'(pend_offset) + 14'(pend_len) + 14'd15) >> 4);
  assign pend_client_beats = RemW'((14'(pend_len) + 14'd15) >> 4);

  // Burst candidate
  logic [        8:0] beats_to_page;
  logic [  BeatW-1:0] beats_cap;
  logic               ends_raw;
  logic               trim;
  logic               burst_ends;
  logic [  BeatW-1:0] burst_beats;
  logic               burst_hole;
  logic               burst_split;
  logic [CreditW-1:0] charge;
  logic [CreditW-1:0] credit_q;
  logic [     PtrW:0] fifo_count_q;
  logic               act_flushed;

  assign beats_to_page = 9'd256 - {1'b0, act_addr_q[7:0]};
  assign beats_cap = (beats_to_page < 9'(MaxBeats)) ? BeatW'(beats_to_page) : BeatW'(MaxBeats);
  assign ends_raw = act_rem_q <= RemW'(beats_cap);
  assign burst_hole = act_first_q && (act_offset_q != '0);

  // A final burst of eight beats that ends in a split beat would need nine credits, so it
  // gives up its last beat to one more burst.
  assign trim = ends_raw && act_split_q && !burst_hole && (act_rem_q == RemW'(MaxBeats));
  assign burst_ends = ends_raw && !trim;
  assign burst_beats = trim ? BeatW'(MaxBeats - 1) : (ends_raw ? BeatW'(act_rem_q) : beats_cap);
  assign burst_split = burst_ends && act_split_q;

  // A burst is charged the client beats it yields: one less if it opens a request that starts
  // inside a beat, one more if it ends in a split beat.
  assign charge = CreditW'(burst_beats) - CreditW'(burst_hole) + CreditW'(burst_split);
  assign act_flushed = Flushable && flush_valid_i && (act_ctx_q == flush_ctx_i);

  assign burst_valid_o = act_valid_q && !act_flushed && (credit_q >= charge) &&
      (fifo_count_q != (PtrW + 1)'(Depth));
  assign burst_addr_o = {act_addr_q, 4'h0};
  assign burst_len_o = AXI_LEN_W'(burst_beats - 1'b1);

  assign act_load = pend_valid_q && !pend_flushed &&
      (!act_valid_q || act_flushed || (burst_issue_i && burst_ends));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
    end else if (act_load) begin
      act_valid_q <= 1'b1;
    end else if (act_flushed || (burst_issue_i && burst_ends)) begin
      act_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_ctx_q        <= pend_q.ctx;
      act_gen_q        <= pend_q.gen;
      act_addr_q       <= pend_q.addr[AXI_ADDR_W-1:4];
      act_rem_q        <= pend_axi_beats;
      act_first_q      <= 1'b1;
      act_offset_q     <= pend_offset;
      act_split_q      <= (pend_offset != '0) && (pend_axi_beats == pend_client_beats);
      act_last_bytes_q <= (pend_len[3:0] == '0) ? BytesW'(16) : BytesW'(pend_len[3:0]);
    end else if (burst_issue_i) begin
      act_addr_q  <= act_addr_q + (AXI_ADDR_W - 4)'(burst_beats);
      act_rem_q   <= act_rem_q - RemW'(burst_beats);
      act_first_q <= 1'b0;
    end
  end

  // OUTSTANDING BURSTS
  burst_t             fifo_q       [Depth];
  logic   [Depth-1:0] fifo_used_q;
  logic   [ PtrW-1:0] wr_ptr_q;
  logic   [ PtrW-1:0] rd_ptr_q;
  logic   [BeatW-1:0] beat_index_q;
  burst_t             head;
  logic               head_done;

  assign head      = fifo_q[rd_ptr_q];
  assign head_done = r_valid_i && (beat_index_q == head.beats - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      fifo_count_q <= '0;
      fifo_used_q  <= '0;
      beat_index_q <= '0;
    end else begin
      if (burst_issue_i) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (head_done) rd_ptr_q <= rd_ptr_q + 1'b1;
      fifo_count_q <= fifo_count_q + (PtrW + 1)'(burst_issue_i) - (PtrW + 1)'(head_done);
      for (int unsigned i = 0; i < Depth; i++) begin
        if (burst_issue_i && (wr_ptr_q == PtrW'(i))) fifo_used_q[i] <= 1'b1;
        else if (head_done && (rd_ptr_q == PtrW'(i))) fifo_used_q[i] <= 1'b0;
      end
      if (head_done) beat_index_q <= '0;
      else if (r_valid_i) beat_index_q <= beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (burst_issue_i && (wr_ptr_q == PtrW'(i))) begin
        fifo_q[i] <= '{
            ctx: act_ctx_q,
            gen: act_gen_q,
            beats: burst_beats,
            first: act_first_q,
            last: burst_ends,
            offset: act_offset_q,
            split_end: burst_split,
            last_bytes: act_last_bytes_q,
            drop: 1'b0
        };
      end else if (Flushable && flush_valid_i && (fifo_q[i].ctx == flush_ctx_i)) begin
        fifo_q[i].drop <= 1'b1;
      end
    end
  end

  // REALIGNMENT
  // A request that starts inside a beat yields nothing on its first AXI beat and may yield two
  // client beats on its last one. The second waits in a one-entry holding register, which is
  // always empty again by the next split beat because a request with a split beat starts
  // with an empty one.
  logic                      first_beat;
  logic                      last_beat;
  logic                      hole;
  logic                      split_end;
  logic                      drop;
  logic                      beat_err;
  logic                      err_q;
  logic                      reported_q;
  logic     [AXI_DATA_W-1:0] carry_q;
  logic                      carry_err_q;
  logic     [           6:0] shift;
  logic     [AXI_DATA_W-1:0] tail_data;
  logic     [AXI_DATA_W-1:0] joined_data;
  logic     [           1:0] new_count;
  rd_beat_t                  new_beat    [2];

  assign first_beat = head.first && (beat_index_q == '0);
  assign last_beat = head.last && (beat_index_q == head.beats - 1'b1);
  assign hole = first_beat && (head.offset != '0);
  assign split_end = last_beat && head.split_end;
  assign drop = head.drop || (Flushable && flush_valid_i && (head.ctx == flush_ctx_i));
  assign beat_err = r_err_i || (err_q && !first_beat);
  assign shift = {head.offset, 3'b000};
  assign tail_data = r_data_i >> shift;
  assign joined_data = (head.offset == '0) ? r_data_i :
      ((carry_q >> shift) | (r_data_i << (8'd128 - 8'(shift))));
  assign new_count = 2'd1 - 2'(hole) + 2'(split_end);

  always_comb begin
    new_beat[0]        = '0;
    new_beat[0].ctx    = head.ctx;
    new_beat[0].gen    = head.gen;
    new_beat[0].client = Client;
    new_beat[1]        = new_beat[0];
    new_beat[0].data   = hole ? tail_data : joined_data;
    new_beat[0].err    = beat_err || (!hole && (head.offset != '0) && carry_err_q);
    new_beat[0].last   = last_beat && !(split_end && !hole);
    new_beat[0].bytes  = new_beat[0].last ? head.last_bytes : BytesW'(16);
    new_beat[1].data   = tail_data;
    new_beat[1].err    = beat_err;
    new_beat[1].last   = 1'b1;
    new_beat[1].bytes  = head.last_bytes;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q       <= 1'b0;
      reported_q  <= 1'b0;
      carry_err_q <= 1'b0;
    end else if (r_valid_i) begin
      err_q       <= beat_err;
      reported_q  <= (reported_q && !first_beat) || fail_valid_o;
      carry_err_q <= beat_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) carry_q <= r_data_i;
  end

  assign fail_valid_o = Flushable && r_valid_i && beat_err && !drop && !(reported_q && !first_beat);
  assign fail_ctx_o = head.ctx;
  assign fail_gen_o = head.gen;

  // OUTPUT AND HOLDING REGISTERS
  logic           out_valid_q;
  rd_beat_t       out_q;
  logic           hold_valid_q;
  rd_beat_t       hold_q;
  logic           out_flushed;
  logic           hold_flushed;
  logic           hold_live;
  logic     [1:0] live_count;
  logic     [2:0] refund;
  rd_beat_t       pick         [2];
  logic     [2:0] pick_count;

  assign out_flushed = Flushable && flush_valid_i && (out_q.ctx == flush_ctx_i);
  assign hold_flushed = Flushable && flush_valid_i && (hold_q.ctx == flush_ctx_i);
  assign hold_live = hold_valid_q && !hold_flushed;
  assign live_count = (r_valid_i && !drop) ? new_count : 2'd0;
  assign refund       = ((r_valid_i && drop) ? 3'(new_count) : 3'd0) +
      3'(out_valid_q && out_flushed) + 3'(hold_valid_q && hold_flushed);
  assign pick[0] = hold_live ? hold_q : new_beat[0];
  assign pick[1] = hold_live ? new_beat[0] : new_beat[1];
  assign pick_count = 3'(hold_live) + 3'(live_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= pick_count != '0;
      hold_valid_q <= pick_count == 3'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q  <= pick[0];
    hold_q <= pick[1];
  end

  assign beat_valid_o = out_valid_q && !out_flushed;
  assign beat_o       = out_q;

  // CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(RD_CREDITS);
    end else begin
      credit_q <= credit_q + CreditW'(credit_i) + CreditW'(refund) -
          (burst_issue_i ? charge : CreditW'(0));
    end
  end

  // CONTEXT OCCUPANCY
  always_comb begin
    busy_o = '0;
    if (Flushable) begin
      if (pend_valid_q) busy_o[pend_q.ctx] = 1'b1;
      if (act_valid_q) busy_o[act_ctx_q] = 1'b1;
      if (out_valid_q) busy_o[out_q.ctx] = 1'b1;
      if (hold_valid_q) busy_o[hold_q.ctx] = 1'b1;
      for (int unsigned i = 0; i < Depth; i++) begin
        if (fifo_used_q[i]) busy_o[fifo_q[i].ctx] = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(RD_CREDITS));
  a_issue_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_issue_i |-> burst_valid_o);
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> fifo_count_q != '0);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i |-> r_last_i == (beat_index_q == head.beats - 1'b1));
  a_hold_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold_live && (live_count == 2'd2)));
  a_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= (PtrW + 1)'(Depth));
  a_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (req_i.len != '0) && (req_i.len <= MSG_LEN_W'(MSG_MAX_BYTES)));
  a_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> 9'(act_addr_q[7:0]) + 9'(burst_beats) <= 9'd256);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> $stable(
      req_i
  ) || flush_valid_i || $past(
      flush_valid_i
  ));
`endif

endmodule
