// Message expansion by expand_message_xmd over SHA-256, four interleaved streams.
module hbv_xmd #(
    parameter hbv_pkg::hbv_cfg_t Cfg         = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               xmd_start_t = hbv_pkg::hbv_xmd_start_t,
    parameter type               done_t      = hbv_pkg::hbv_done_t,
    parameter type               rd_req_t    = hbv_pkg::hbv_rd_req_t,
    parameter type               rd_beat_t   = hbv_pkg::hbv_rd_beat_t,
    parameter type               lb_wr_t     = hbv_pkg::hbv_lb_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Job table
    input  logic                                   xmd_start_valid_i,
    output logic                                   xmd_start_ready_o,
    input  xmd_start_t                             xmd_start_i,
    output logic                                   xmd_done_valid_o,
    output done_t                                  xmd_done_o,
    input  logic                                   flush_valid_i,
    input  logic       [       hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic       [hbv_pkg::MAX_CONTEXTS-1:0] idle_o,

    // Host memory reads
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output rd_req_t  rd_req_o,
    input  logic     rd_beat_valid_i,
    input  rd_beat_t rd_beat_i,
    output logic     rd_credit_o,

    // DST table
    input  logic [hbv_pkg::DST_SLOTS*8-1:0] dst_len_i,
    output logic                            dst_rd_en_o,
    output logic [ hbv_pkg::DST_SLOT_W-1:0] dst_rd_slot_o,
    output logic [                     5:0] dst_rd_word_o,
    input  logic [                    31:0] dst_rd_data_i,

    // Load buffer
    input  logic   [hbv_pkg::MAX_CONTEXTS*hbv_pkg::LB_SLOTS-1:0] lb_valid_i,
    output logic                                                 lb_wr_valid_o,
    input  logic                                                 lb_wr_ready_i,
    output lb_wr_t                                               lb_wr_o
);

  import hbv_pkg::*;

  localparam int unsigned NumStreams = 4;
  localparam int unsigned StreamW = 2;
  localparam int unsigned HashSlotsG2 = 8;  // load-buffer slots 0..7
  localparam int unsigned HashSlotsG1 = HASH_G1_LB_WORDS;  // slots 0..3

  typedef logic [StreamW-1:0] stream_t;

  function automatic logic [MAX_CONTEXTS-1:0] round_robin(logic [MAX_CONTEXTS-1:0] request,
                                                          logic [MAX_CONTEXTS-1:0] last);
    logic [MAX_CONTEXTS-1:0] above;
    above = request & ~((last << 1) - 1'b1);
    if (above != '0) return above & (~above + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [CTX_W-1:0] onehot_index(logic [MAX_CONTEXTS-1:0] onehot);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < MAX_CONTEXTS; i++) begin
      if (onehot[i]) index |= CTX_W'(i);
    end
    return index;
  endfunction

  // STREAM SIGNALS
  // A dropped stream is one being flushed or failed by a bus error.
  logic [NumStreams-1:0] stream_start;
  logic [NumStreams-1:0] stream_busy;
  logic [NumStreams-1:0] stream_kill;
  logic [NumStreams-1:0] stream_drop;
  logic [NumStreams-1:0] copy_want;
  logic [NumStreams-1:0] copy_take;
  logic [NumStreams-1:0] copy_done;
  logic [NumStreams-1:0] req_want;
  logic [NumStreams-1:0] req_take;
  logic [NumStreams-1:0] beat_expect;
  logic [NumStreams-1:0] beat_take;
  logic [NumStreams-1:0] beat_err;
  logic [NumStreams-1:0] chunk_want;
  logic [NumStreams-1:0] chunk_take;
  logic [NumStreams-1:0] chunk_dst;
  logic [NumStreams-1:0] chunk_close;
  logic [NumStreams-1:0] stream_ins;
  logic [NumStreams-1:0] slot;
  logic [NumStreams-1:0] round_issue;
  logic [NumStreams-1:0] stream_wb;
  logic [NumStreams-1:0] out_want;
  logic [NumStreams-1:0] out_take;
  logic [NumStreams-1:0] out_last;

  logic [CTX_W-1:0] stream_ctx[NumStreams];
  logic [GEN_W-1:0] stream_gen[NumStreams];
  logic [7:0] stream_dst_len[NumStreams];
  logic [AXI_ADDR_W-1:0] req_addr[NumStreams];
  logic [6:0] req_len[NumStreams];
  logic [5:0] stream_fill[NumStreams];
  logic [127:0] chunk_word[NumStreams];
  logic [3:0] chunk_dst_word[NumStreams];
  logic [3:0] chunk_offset[NumStreams];
  logic [4:0] chunk_bytes[NumStreams];
  logic [5:0] stream_round[NumStreams];
  logic [255:0] stream_state[NumStreams];
  logic [31:0] stream_w0[NumStreams];
  logic [31:0] stream_w1[NumStreams];
  logic [31:0] stream_w9[NumStreams];
  logic [31:0] stream_w14[NumStreams];
  logic [2:0] out_slot[NumStreams];
  logic [255:0] out_data[NumStreams];

  logic [MAX_CONTEXTS-1:0] flush_hit;

  always_comb begin
    flush_hit = '0;
    flush_hit[flush_ctx_i] = flush_valid_i;
  end

  // PENDING STARTS
  logic                          alive_q;
  logic       [MAX_CONTEXTS-1:0] pend_valid_q;
  xmd_start_t                    pend_q       [MAX_CONTEXTS];
  logic                          start_accept;
  logic       [MAX_CONTEXTS-1:0] start_set;
  logic       [MAX_CONTEXTS-1:0] grant_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign xmd_start_ready_o = alive_q && !pend_valid_q[xmd_start_i.ctx];
  assign start_accept = xmd_start_valid_i && xmd_start_ready_o;

  always_comb begin
    start_set = '0;
    start_set[xmd_start_i.ctx] = start_accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= (pend_valid_q | start_set) & ~grant_clear & ~flush_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_accept) pend_q[xmd_start_i.ctx] <= xmd_start_i;
  end

  // STREAM GRANT
  logic       [MAX_CONTEXTS-1:0] lb_free;
  logic       [MAX_CONTEXTS-1:0] ctx_enabled;
  logic       [MAX_CONTEXTS-1:0] grant_request;
  logic       [MAX_CONTEXTS-1:0] grant_onehot;
  logic       [MAX_CONTEXTS-1:0] grant_last_q;
  logic       [       CTX_W-1:0] grant_ctx;
  logic                          grant_valid;
  stream_t                       free_stream;
  logic                          free_any;
  xmd_start_t                    grant_job;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_lb_free
    assign lb_free[c] = pend_q[c].g1 ? ~|lb_valid_i[c*LB_SLOTS+:HashSlotsG1]
                                     : ~|lb_valid_i[c*LB_SLOTS+:HashSlotsG2];
    assign ctx_enabled[c] = (c < Cfg.num_contexts);
  end

  always_comb begin
    free_any = 1'b0;
    free_stream = '0;
    for (int s = int'(NumStreams) - 1; s >= 0; s--) begin
      if (!stream_busy[s]) begin
        free_any = 1'b1;
        free_stream = stream_t'(s);
      end
    end
  end

  assign grant_request = pend_valid_q & lb_free & ctx_enabled & ~flush_hit;
  assign grant_onehot = round_robin(grant_request, grant_last_q);
  assign grant_ctx = onehot_index(grant_onehot);
  assign grant_valid = free_any && (grant_request != '0);
  assign grant_clear = grant_valid ? grant_onehot : '0;
  assign grant_job = pend_q[grant_ctx];

  always_comb begin
    stream_start = '0;
    stream_start[free_stream] = grant_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grant_last_q <= '0;
    else if (grant_valid) grant_last_q <= grant_onehot;
  end

  // INSERTION STAGE
  logic                  ins_valid_q;
  stream_t               ins_stream_q;
  logic     [127:0]      ins_word_q;
  logic                  ins_dst_q;
  logic     [  3:0]      ins_offset_q;
  logic     [  5:0]      ins_fill_q;
  logic     [  4:0]      ins_bytes_q;
  logic                  ins_close_q;
  logic     [127:0]      dst_ram_rdata;

  // STREAMS
  logic                  beat_valid;
  rd_beat_t              beat_head;
  logic                  wb_valid;
  stream_t               wb_stream;
  logic     [ 31:0]      wb_a;
  logic     [ 31:0]      wb_e;
  logic     [ 31:0]      wb_w;
  logic     [ 63:0][7:0] ins_data;
  logic     [ 63:0]      ins_enable;
  stream_t               phase_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    assign slot[s] = (phase_q == stream_t'(s));
    assign stream_wb[s] = wb_valid && (wb_stream == stream_t'(s));
    assign stream_ins[s] = ins_valid_q && (ins_stream_q == stream_t'(s));

    hbv_xmd_stream u_stream (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (stream_start[s]),
        .start_ctx_i     (grant_job.ctx),
        .start_gen_i     (grant_job.gen),
        .start_addr_i    (grant_job.msg_addr),
        .start_len_i     (grant_job.msg_len),
        .start_dst_len_i (dst_len_i[{grant_job.dst_slot, 3'b000}+:8]),
        .start_g1_i      (grant_job.g1),
        .flush_valid_i   (flush_valid_i),
        .flush_ctx_i     (flush_ctx_i),
        .busy_o          (stream_busy[s]),
        .kill_o          (stream_kill[s]),
        .ctx_o           (stream_ctx[s]),
        .gen_o           (stream_gen[s]),
        .copy_want_o     (copy_want[s]),
        .copy_take_i     (copy_take[s]),
        .copy_done_i     (copy_done[s]),
        .dst_len_o       (stream_dst_len[s]),
        .req_want_o      (req_want[s]),
        .req_addr_o      (req_addr[s]),
        .req_len_o       (req_len[s]),
        .req_take_i      (req_take[s]),
        .beat_expect_o   (beat_expect[s]),
        .beat_take_i     (beat_take[s]),
        .beat_bytes_i    (beat_head.bytes),
        .beat_last_i     (beat_head.last),
        .beat_err_i      (beat_err[s]),
        .fill_o          (stream_fill[s]),
        .chunk_want_o    (chunk_want[s]),
        .chunk_take_i    (chunk_take[s]),
        .chunk_word_o    (chunk_word[s]),
        .chunk_dst_o     (chunk_dst[s]),
        .chunk_dst_word_o(chunk_dst_word[s]),
        .chunk_offset_o  (chunk_offset[s]),
        .chunk_bytes_o   (chunk_bytes[s]),
        .chunk_close_o   (chunk_close[s]),
        .ins_valid_i     (stream_ins[s]),
        .ins_data_i      (ins_data),
        .ins_enable_i    (ins_enable),
        .ins_close_i     (ins_close_q),
        .slot_i          (slot[s]),
        .round_issue_o   (round_issue[s]),
        .round_o         (stream_round[s]),
        .state_o         (stream_state[s]),
        .w0_o            (stream_w0[s]),
        .w1_o            (stream_w1[s]),
        .w9_o            (stream_w9[s]),
        .w14_o           (stream_w14[s]),
        .wb_valid_i      (stream_wb[s]),
        .wb_a_i          (wb_a),
        .wb_e_i          (wb_e),
        .wb_w_i          (wb_w),
        .out_want_o      (out_want[s]),
        .out_take_i      (out_take[s]),
        .out_slot_o      (out_slot[s]),
        .out_data_o      (out_data[s]),
        .out_last_o      (out_last[s])
    );
  end

  // READ REQUESTS
  logic                       req_pick;
  stream_t                    req_pick_stream;
  logic    [MAX_CONTEXTS-1:0] req_last_q;
  logic    [MAX_CONTEXTS-1:0] req_onehot;
  logic                       rd_req_valid_q;
  rd_req_t                    rd_req_q;

  assign req_onehot = round_robin(
      {{(MAX_CONTEXTS - NumStreams) {1'b0}}, req_want & ~stream_drop}, req_last_q
  );
  assign req_pick = (req_onehot != '0) && (!rd_req_valid_q || rd_req_ready_i);
  assign req_pick_stream = stream_t'(onehot_index(req_onehot));

  always_comb begin
    req_take = '0;
    req_take[req_pick_stream] = req_pick;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      req_last_q     <= '0;
    end else begin
      if (req_pick) begin
        rd_req_valid_q <= 1'b1;
        req_last_q     <= req_onehot;
      end else if (rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_pick) begin
      rd_req_q.ctx    <= stream_ctx[req_pick_stream];
      rd_req_q.gen    <= stream_gen[req_pick_stream];
      rd_req_q.client <= CLIENT_XMD;
      rd_req_q.addr   <= req_addr[req_pick_stream];
      rd_req_q.len    <= MSG_LEN_W'(req_len[req_pick_stream]);
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o = rd_req_q;

  // BEATS
  logic                               beat_fifo_ready;
  logic    [          NumStreams-1:0] beat_match;
  logic                               beat_insert;
  stream_t                            beat_stream;
  logic                               rd_credit_q;
  logic    [$clog2(RD_CREDITS+1)-1:0] beat_count;

  hbv_fifo #(
      .data_t(rd_beat_t),
      .Depth (RD_CREDITS)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_beat_valid_i),
      .in_ready_o (beat_fifo_ready),
      .in_data_i  (rd_beat_i),
      .out_valid_o(beat_valid),
      .out_ready_i(1'b1),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  always_comb begin
    beat_stream = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      beat_match[s] = beat_valid && stream_busy[s] && beat_expect[s]
          && (stream_ctx[s] == beat_head.ctx) && (stream_gen[s] == beat_head.gen);
      if (beat_match[s]) beat_stream = stream_t'(s);
    end
  end

  assign beat_insert = (beat_match != '0) && !beat_head.err && !stream_kill[beat_stream];
  assign beat_take = beat_insert ? NumStreams'(1) << beat_stream : '0;
  assign beat_err = beat_head.err ? beat_match : '0;
  assign stream_drop = stream_kill | beat_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_credit_q <= 1'b0;
    else rd_credit_q <= beat_valid;
  end

  assign rd_credit_o = rd_credit_q;

  // CHUNK PICK
  logic    [MAX_CONTEXTS-1:0] chunk_last_q;
  logic    [MAX_CONTEXTS-1:0] chunk_onehot;
  logic                       chunk_pick;
  stream_t                    chunk_stream;

  assign chunk_onehot = round_robin(
      {{(MAX_CONTEXTS - NumStreams) {1'b0}}, chunk_want & ~stream_drop}, chunk_last_q
  );
  assign chunk_pick = (chunk_onehot != '0) && !beat_insert;
  assign chunk_stream = stream_t'(onehot_index(chunk_onehot));
  assign chunk_take = chunk_pick ? NumStreams'(1) << chunk_stream : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_last_q <= '0;
      ins_valid_q  <= 1'b0;
    end else begin
      if (chunk_pick) chunk_last_q <= chunk_onehot;
      ins_valid_q <= beat_insert || chunk_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_insert) begin
      ins_stream_q <= beat_stream;
      ins_word_q   <= beat_head.data;
      ins_dst_q    <= 1'b0;
      ins_offset_q <= '0;
      ins_fill_q   <= stream_fill[beat_stream];
      ins_bytes_q  <= beat_head.bytes;
      ins_close_q  <= (7'(stream_fill[beat_stream]) + 7'(beat_head.bytes) == 7'd64);
    end else if (chunk_pick) begin
      ins_stream_q <= chunk_stream;
      ins_word_q   <= chunk_word[chunk_stream];
      ins_dst_q    <= chunk_dst[chunk_stream];
      ins_offset_q <= chunk_offset[chunk_stream];
      ins_fill_q   <= stream_fill[chunk_stream];
      ins_bytes_q  <= chunk_bytes[chunk_stream];
      ins_close_q  <= chunk_close[chunk_stream];
    end
  end

  // DST COPIES
  logic dst_read;

  assign dst_read = chunk_pick && chunk_dst[chunk_stream];

  hbv_xmd_dst #(
      .NumStreams(NumStreams)
  ) u_dst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_i       (grant_valid),
      .grant_stream_i(free_stream),
      .grant_slot_i  (grant_job.dst_slot),
      .copy_want_i   (copy_want),
      .drop_i        (stream_drop),
      .dst_len_i     (stream_dst_len),
      .copy_take_o   (copy_take),
      .copy_done_o   (copy_done),
      .dst_rd_en_o   (dst_rd_en_o),
      .dst_rd_slot_o (dst_rd_slot_o),
      .dst_rd_word_o (dst_rd_word_o),
      .dst_rd_data_i (dst_rd_data_i),
      .read_i        (dst_read),
      .read_stream_i (chunk_stream),
      .read_word_i   (chunk_dst_word[chunk_stream]),
      .read_data_o   (dst_ram_rdata)
  );

  // INSERTION
  // Rotate the source word so that its byte at the offset lands on the fill position, then
  // repeat it across the block and keep only the bytes of this chunk.
  logic [127:0]      ins_source;
  logic [ 15:0][7:0] ins_rotated;
  logic [  3:0]      ins_rotate;
  logic [  6:0]      ins_end;

  assign ins_source = ins_dst_q ? dst_ram_rdata : ins_word_q;
  assign ins_rotate = ins_fill_q[3:0] - ins_offset_q;
  assign ins_end = 7'(ins_fill_q) + 7'(ins_bytes_q);

  always_comb begin
    for (int unsigned i = 0; i < 16; i++) begin
      ins_rotated[i] = ins_source[{4'(i)-ins_rotate, 3'b000}+:8];
    end
    for (int unsigned k = 0; k < 64; k++) begin
      ins_data[k]   = ins_rotated[k%16];
      ins_enable[k] = (7'(k) >= 7'(ins_fill_q)) && (7'(k) < ins_end);
    end
  end

  // ROUND SLOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  hbv_sha256_round #(
      .StreamW(StreamW)
  ) u_round (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (round_issue[phase_q]),
      .issue_stream_i(phase_q),
      .issue_round_i (stream_round[phase_q]),
      .issue_state_i (stream_state[phase_q]),
      .issue_w0_i    (stream_w0[phase_q]),
      .issue_w1_i    (stream_w1[phase_q]),
      .issue_w9_i    (stream_w9[phase_q]),
      .issue_w14_i   (stream_w14[phase_q]),
      .wb_valid_o    (wb_valid),
      .wb_stream_o   (wb_stream),
      .wb_a_o        (wb_a),
      .wb_e_o        (wb_e),
      .wb_w_o        (wb_w)
  );


  // LOAD-BUFFER WRITES
  logic    [MAX_CONTEXTS-1:0] out_last_q;
  logic    [MAX_CONTEXTS-1:0] out_onehot;
  logic                       out_pick;
  stream_t                    out_stream;
  logic                       lb_wr_valid_q;
  lb_wr_t                     lb_wr_q;
  logic                       wr_last_q;
  logic                       wr_dead_q;
  logic                       wr_accept;
  logic                       done_valid_q;
  done_t                      done_q;

  assign out_onehot = round_robin(
      {{(MAX_CONTEXTS - NumStreams) {1'b0}}, out_want & ~stream_drop}, out_last_q
  );
  assign out_pick = (out_onehot != '0) && (!lb_wr_valid_q || lb_wr_ready_i);
  assign out_stream = stream_t'(onehot_index(out_onehot));
  assign out_take = out_pick ? NumStreams'(1) << out_stream : '0;
  assign wr_accept = lb_wr_valid_q && lb_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_wr_valid_q <= 1'b0;
      out_last_q    <= '0;
      wr_dead_q     <= 1'b0;
      done_valid_q  <= 1'b0;
    end else begin
      done_valid_q <= wr_accept && wr_last_q && !wr_dead_q && !flush_hit[lb_wr_q.ctx];
      if (out_pick) begin
        lb_wr_valid_q <= 1'b1;
        out_last_q    <= out_onehot;
        wr_dead_q     <= 1'b0;
      end else begin
        if (wr_accept) lb_wr_valid_q <= 1'b0;
        if (lb_wr_valid_q && flush_hit[lb_wr_q.ctx]) wr_dead_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pick) begin
      lb_wr_q.ctx       <= stream_ctx[out_stream];
      lb_wr_q.gen       <= stream_gen[out_stream];
      lb_wr_q.slot      <= LB_SLOT_W'(out_slot[out_stream]);
      lb_wr_q.side_sign <= 1'b0;
      lb_wr_q.side_inf  <= 1'b0;
      lb_wr_q.data      <= FP_W'(out_data[out_stream]);
      wr_last_q         <= out_last[out_stream];
    end
    if (wr_accept) begin
      done_q.ctx <= lb_wr_q.ctx;
      done_q.gen <= lb_wr_q.gen;
    end
  end

  assign lb_wr_valid_o = lb_wr_valid_q;
  assign lb_wr_o = lb_wr_q;
  assign xmd_done_valid_o = done_valid_q;
  assign xmd_done_o = done_q;

  // IDLE
  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      idle_o[c] = !pend_valid_q[c];
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (stream_busy[s] && (stream_ctx[s] == CTX_W'(c))) idle_o[c] = 1'b0;
      end
      if (rd_req_valid_q && (rd_req_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (lb_wr_valid_q && (lb_wr_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (done_valid_q && (done_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_valid_i |-> beat_fifo_ready);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_lb_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_wr_valid_o && !lb_wr_ready_i |=> lb_wr_valid_o && $stable(
      lb_wr_o
  ));
  a_start_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      xmd_start_valid_i && !xmd_start_ready_o |=> xmd_start_valid_i && $stable(
      xmd_start_i
  ));
  a_one_slot_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      round_issue
  ) && ((round_issue & ~slot) == '0));
  a_beat_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid |-> (beat_head.client == CLIENT_XMD) && (32'(beat_count) <= RD_CREDITS));
  a_beat_one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(beat_match));
  a_lb_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_wr_valid_o && !wr_dead_q |-> !lb_valid_i[{
    lb_wr_o.ctx, lb_wr_o.slot
  }]);
  a_grant_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid |-> (lb_valid_i[{grant_ctx, LB_SLOT_W'(0)}+:HashSlotsG1] == '0)
      && (grant_job.g1 || (lb_valid_i[{grant_ctx, LB_SLOT_W'(0)}+:HashSlotsG2] == '0)));
  a_grant_free_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stream_start & stream_busy) == '0);
`endif

endmodule
