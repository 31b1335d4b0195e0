// Write path: burst splitting, write data realignment and response collection.
module hbv_dma_wr #(
    parameter type wr_req_t  = hbv_pkg::hbv_wr_req_t,
    parameter type wr_beat_t = hbv_pkg::hbv_wr_beat_t,
    parameter type wr_rsp_t  = hbv_pkg::hbv_wr_rsp_t,
    parameter int unsigned MaxWrites = hbv_pkg::AXI_MAX_WRITES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i, // new bursts may be issued

    input  logic    [hbv_pkg::NUM_CLIENTS-1:0] req_valid_i,
    output logic    [hbv_pkg::NUM_CLIENTS-1:0] req_ready_o,
    input  wr_req_t                            req_i      [hbv_pkg::NUM_CLIENTS],

    input  logic     [hbv_pkg::NUM_CLIENTS-1:0] beat_valid_i,
    output logic     [hbv_pkg::NUM_CLIENTS-1:0] beat_ready_o,
    input  wr_beat_t                            beat_i      [hbv_pkg::NUM_CLIENTS],

    output logic    [hbv_pkg::NUM_CLIENTS-1:0] rsp_valid_o,
    output wr_rsp_t                            rsp_o,

    output logic [  hbv_pkg::AXI_ID_W-1:0] aw_id_o,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] aw_addr_o,
    output logic [ hbv_pkg::AXI_LEN_W-1:0] aw_len_o,
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,

    output logic [hbv_pkg::AXI_DATA_W-1:0] w_data_o,
    output logic [hbv_pkg::AXI_STRB_W-1:0] w_strb_o,
    output logic                           w_last_o,
    output logic                           w_valid_o,
    input  logic                           w_ready_i,

    input logic [hbv_pkg::AXI_ID_W-1:0] b_id_i,
    input logic [                  1:0] b_resp_i,
    input logic                         b_valid_i,

    output logic                      fail_valid_o,
    output logic [hbv_pkg::CTX_W-1:0] fail_ctx_o,
    output logic [hbv_pkg::GEN_W-1:0] fail_gen_o,

    output logic [hbv_pkg::MAX_CONTEXTS-1:0] busy_o,
    output logic                             idle_o   // no burst issued and unanswered
);

  import hbv_pkg::*;

  localparam int unsigned NumClients = NUM_CLIENTS;
  localparam int unsigned ClientW = 2;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BeatW = 5;
  localparam int unsigned RemW = 9;
  localparam int unsigned Depth = MaxWrites;
  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [BeatW-1:0]   beats;
    logic               first;
    logic               last;
    logic [3:0]         offset;
    logic               extra;      // the last AXI beat takes no client beat
    logic [4:0]         end_bytes;  // bytes written in the last AXI beat
  } wburst_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic             last;
  } bburst_t;

  // REQUEST ARBITRATION
  logic                  act_valid_q;
  logic [   ClientW-1:0] act_client_q;
  logic [     CTX_W-1:0] act_ctx_q;
  logic [     GEN_W-1:0] act_gen_q;
  logic [AXI_ADDR_W-5:0] act_addr_q;
  logic [      RemW-1:0] act_rem_q;
  logic                  act_first_q;
  logic [           3:0] act_offset_q;
  logic                  act_extra_q;
  logic [           4:0] act_end_bytes_q;
  logic [   ClientW-1:0] rr_q;
  logic [   ClientW-1:0] pick;
  logic                  pick_valid;
  logic                  act_load;
  logic                  issue;
  logic                  burst_ends;
  logic [     BeatW-1:0] burst_beats;

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int unsigned k = 1; k <= NumClients; k++) begin
      logic [ClientW-1:0] c;
      int unsigned        next;
      next = 32'(rr_q) + k;
      if (next >= NumClients) next = next - NumClients;
      c = ClientW'(next);
      if (32'(c) < NumClients) begin
        if (req_valid_i[c] && !pick_valid) begin
          pick       = c;
          pick_valid = 1'b1;
        end
      end
    end
  end

  assign act_load = pick_valid && (!act_valid_q || (issue && burst_ends));

  always_comb begin
    req_ready_o = '0;
    if (act_load) req_ready_o[pick] = 1'b1;
  end

  // The client field repeats the port that the request came in on.
  /* verilator lint_off UNUSEDSIGNAL */
  wr_req_t            pick_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [    12:0] new_len;
  logic    [     3:0] new_offset;
  logic    [RemW-1:0] new_axi_beats;
  logic    [RemW-1:0] new_client_beats;
  logic    [     4:0] new_end;

  assign pick_req         = (32'(pick) < NumClients) ? req_i[pick] : '0;
  assign new_len          = pick_req.len[12:0];
  assign new_offset       = pick_req.addr[3:0];
  assign new_axi_beats    = RemW'((14'(new_offset) + 14'(new_len) + 14'd15) >> 4);
  assign new_client_beats = RemW'((14'(new_len) + 14'd15) >> 4);
  assign new_end          = 5'(((14'(new_offset) + 14'(new_len) - 14'd1) & 14'hf) + 14'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      rr_q        <= '0;
    end else if (act_load) begin
      act_valid_q <= 1'b1;
      rr_q        <= pick;
    end else if (issue && burst_ends) begin
      act_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_client_q    <= pick;
      act_ctx_q       <= pick_req.ctx;
      act_gen_q       <= pick_req.gen;
      act_addr_q      <= pick_req.addr[AXI_ADDR_W-1:4];
      act_rem_q       <= new_axi_beats;
      act_first_q     <= 1'b1;
      act_offset_q    <= new_offset;
      act_extra_q     <= new_axi_beats != new_client_beats;
      act_end_bytes_q <= new_end;
    end else if (issue) begin
      act_addr_q  <= act_addr_q + (AXI_ADDR_W - 4)'(burst_beats);
      act_rem_q   <= act_rem_q - RemW'(burst_beats);
      act_first_q <= 1'b0;
    end
  end

  // BURST ISSUE
  logic [      8:0] beats_to_page;
  logic [BeatW-1:0] beats_cap;
  logic [   PtrW:0] outstanding_q;
  logic             b_pop;
  logic [   PtrW:0] wq_count_q;
  logic             wq_pop;

  assign beats_to_page = 9'd256 - {1'b0, act_addr_q[7:0]};
  assign beats_cap = (beats_to_page < 9'(MaxBeats)) ? BeatW'(beats_to_page) : BeatW'(MaxBeats);
  assign burst_ends = act_rem_q <= RemW'(beats_cap);
  assign burst_beats = burst_ends ? BeatW'(act_rem_q) : beats_cap;

  assign issue = act_valid_q && enable_i && (!aw_valid_o || aw_ready_i) &&
      (outstanding_q != (PtrW + 1)'(Depth)) && (wq_count_q != (PtrW + 1)'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
    end else if (issue) begin
      aw_valid_o <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      aw_id_o   <= AXI_ID_W'(act_client_q);
      aw_addr_o <= {act_addr_q, 4'h0};
      aw_len_o  <= AXI_LEN_W'(burst_beats - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (PtrW + 1)'(issue) - (PtrW + 1)'(b_pop);
    end
  end

  // WRITE DATA QUEUE
  wburst_t            wq_q        [Depth];
  logic    [PtrW-1:0] wq_wr_ptr_q;
  logic    [PtrW-1:0] wq_rd_ptr_q;
  wburst_t            wq_head;

  assign wq_head = wq_q[wq_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_ptr_q <= '0;
      wq_rd_ptr_q <= '0;
      wq_count_q  <= '0;
    end else begin
      if (issue) wq_wr_ptr_q <= wq_wr_ptr_q + 1'b1;
      if (wq_pop) wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      wq_count_q <= wq_count_q + (PtrW + 1)'(issue) - (PtrW + 1)'(wq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      wq_q[wq_wr_ptr_q] <= '{
          client: act_client_q,
          beats: burst_beats,
          first: act_first_q,
          last: burst_ends,
          offset: act_offset_q,
          extra: act_extra_q,
          end_bytes: act_end_bytes_q
      };
    end
  end

  // WRITE DATA
  logic [     BeatW-1:0] w_index_q;
  logic                  w_first;
  logic                  w_last;
  logic                  w_take;
  logic                  w_go;
  logic [AXI_DATA_W-1:0] w_cur;
  logic [AXI_DATA_W-1:0] w_carry_q;
  logic [           6:0] w_shift;
  logic [AXI_DATA_W-1:0] w_aligned;
  logic [AXI_STRB_W-1:0] w_mask;
  logic                  head_beat_valid;
  logic [AXI_DATA_W-1:0] head_beat;

  always_comb begin
    head_beat_valid = 1'b0;
    head_beat       = '0;
    if (32'(wq_head.client) < NumClients) begin
      head_beat_valid = beat_valid_i[wq_head.client];
      head_beat       = beat_i[wq_head.client].data;
    end
  end

  assign w_first = wq_head.first && (w_index_q == '0);
  assign w_last = wq_head.last && (w_index_q == wq_head.beats - 1'b1);
  assign w_take = !(w_last && wq_head.extra);
  assign w_go = (wq_count_q != '0) && (!w_take || head_beat_valid) && (!w_valid_o || w_ready_i);
  assign wq_pop = w_go && (w_index_q == wq_head.beats - 1'b1);
  assign w_cur = w_take ? head_beat : '0;
  assign w_shift = {wq_head.offset, 3'b000};
  assign w_aligned = (wq_head.offset == '0) ? w_cur :
      ((w_cur << w_shift) | (w_carry_q >> (8'd128 - 8'(w_shift))));

  always_comb begin
    for (int unsigned i = 0; i < AXI_STRB_W; i++) begin
      w_mask[i] = !(w_first && (i < 32'(wq_head.offset))) &&
          !(w_last && (i >= 32'(wq_head.end_bytes)));
    end
  end

  always_comb begin
    beat_ready_o = '0;
    if (w_go && w_take) beat_ready_o[wq_head.client] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= 1'b0;
      w_index_q <= '0;
    end else begin
      if (w_go) w_valid_o <= 1'b1;
      else if (w_ready_i) w_valid_o <= 1'b0;
      if (wq_pop) w_index_q <= '0;
      else if (w_go) w_index_q <= w_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_go) begin
      w_data_o <= w_aligned;
      w_strb_o <= w_mask;
      w_last_o <= w_index_q == wq_head.beats - 1'b1;
      if (w_take) w_carry_q <= w_cur;
    end
  end

  // RESPONSES
  bburst_t                             bq_q         [NumClients][Depth];
  logic    [NumClients-1:0][ PtrW-1:0] bq_wr_ptr_q;
  logic    [NumClients-1:0][ PtrW-1:0] bq_rd_ptr_q;
  logic    [NumClients-1:0][Depth-1:0] bq_used_q;
  logic    [NumClients-1:0]            err_acc_q;
  logic    [   ClientW-1:0]            b_client;
  bburst_t                             b_head;
  logic    [      PtrW-1:0]            b_rd_ptr;
  logic                                b_err_acc;
  logic                                b_err;
  logic    [      PtrW-1:0]            issue_wr_ptr;

  assign b_client = ClientW'(b_id_i);
  assign b_pop    = b_valid_i;
  assign b_err    = (b_resp_i == AXI_RESP_SLVERR) || (b_resp_i == AXI_RESP_DECERR);

  always_comb begin
    b_rd_ptr  = '0;
    b_head    = '0;
    b_err_acc = 1'b0;
    if (32'(b_client) < NumClients) begin
      b_rd_ptr  = bq_rd_ptr_q[b_client];
      b_head    = bq_q[b_client][bq_rd_ptr_q[b_client]];
      b_err_acc = err_acc_q[b_client];
    end
  end

  assign issue_wr_ptr = (32'(act_client_q) < NumClients) ? bq_wr_ptr_q[act_client_q] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_wr_ptr_q <= '0;
      bq_rd_ptr_q <= '0;
      bq_used_q   <= '0;
      err_acc_q   <= '0;
      rsp_valid_o <= '0;
    end else begin
      rsp_valid_o <= '0;
      if (issue) begin
        bq_wr_ptr_q[act_client_q] <= issue_wr_ptr + 1'b1;
        bq_used_q[act_client_q][issue_wr_ptr] <= 1'b1;
      end
      if (b_pop) begin
        bq_rd_ptr_q[b_client] <= b_rd_ptr + 1'b1;
        bq_used_q[b_client][b_rd_ptr] <= 1'b0;
        err_acc_q[b_client] <= b_head.last ? 1'b0 : (b_err_acc || b_err);
        rsp_valid_o[b_client] <= b_head.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      bq_q[act_client_q][issue_wr_ptr] <= '{ctx: act_ctx_q, gen: act_gen_q, last: burst_ends};
    end
    if (b_pop) begin
      rsp_o        <= '0;
      rsp_o.ctx    <= b_head.ctx;
      rsp_o.gen    <= b_head.gen;
      rsp_o.client <= hbv_client_e'(b_client);
      rsp_o.err    <= b_err_acc || b_err;
    end
  end

  // Ring writes carry no job, so only client errors of a job are charged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_o <= 1'b0;
    end else begin
      fail_valid_o <= b_pop && b_head.last && (b_err_acc || b_err) &&
          (b_client != ClientW'(CLIENT_RING));
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_pop) begin
      fail_ctx_o <= b_head.ctx;
      fail_gen_o <= b_head.gen;
    end
  end

  // OCCUPANCY
  always_comb begin
    busy_o = '0;
    if (act_valid_q && (act_client_q != ClientW'(CLIENT_RING))) busy_o[act_ctx_q] = 1'b1;
    for (int unsigned c = 0; c < NumClients; c++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if ((c != 32'(CLIENT_RING)) && bq_used_q[c][i]) busy_o[bq_q[c][i].ctx] = 1'b1;
      end
    end
  end

  // A request held in act_valid_q is not on the bus, so it leaves idle_o set. The host resets
  // the block under DRAIN once the bus is idle, and such a request would otherwise hold it off.
  assign idle_o = (outstanding_q == '0) && !aw_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= (PtrW + 1)'(Depth));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i |-> (32'(b_id_i) < NumClients) && bq_used_q[b_client][bq_rd_ptr_q[b_client]]);
  a_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_load |-> (new_len != '0) && (pick_req.len <= MSG_LEN_W'(MSG_MAX_BYTES)));
  a_pick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> 32'(pick) < NumClients);
  a_active_client_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_valid_q |-> 32'(act_client_q) < NumClients);
  a_head_client_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wq_count_q != '0) |-> 32'(wq_head.client) < NumClients);
  a_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> 9'(act_addr_q[7:0]) + 9'(burst_beats) <= 9'd256);
  a_idle_no_write_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> (wq_count_q == '0) && !w_valid_o);
  a_burst_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (outstanding_q != '0) || aw_valid_o || w_valid_o |-> !idle_o);
`endif

endmodule
