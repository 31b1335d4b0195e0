// Byte-level parsing of encodings and records, and the big-endian result encoder.
module hbv_parse #(
    parameter hbv_pkg::hbv_cfg_t Cfg         = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               parse_cmd_t = hbv_pkg::hbv_parse_cmd_t,
    parameter type               done_t      = hbv_pkg::hbv_done_t,
    parameter type               fail_t      = hbv_pkg::hbv_fail_t,
    parameter type               record_t    = hbv_pkg::hbv_record_t,
    parameter type               rd_req_t    = hbv_pkg::hbv_rd_req_t,
    parameter type               rd_beat_t   = hbv_pkg::hbv_rd_beat_t,
    parameter type               lb_wr_t     = hbv_pkg::hbv_lb_wr_t,
    parameter type               store_t     = hbv_pkg::hbv_store_t,
    parameter type               out_req_t   = hbv_pkg::hbv_out_req_t,
    parameter type               out_done_t  = hbv_pkg::hbv_out_done_t,
    parameter type               wr_req_t    = hbv_pkg::hbv_wr_req_t,
    parameter type               wr_beat_t   = hbv_pkg::hbv_wr_beat_t,
    parameter type               wr_rsp_t    = hbv_pkg::hbv_wr_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Job table
    input  logic                                   parse_cmd_valid_i,
    output logic                                   parse_cmd_ready_o,
    input  parse_cmd_t                             parse_cmd_i,
    output logic                                   parse_done_valid_o,
    output done_t                                  parse_done_o,
    output logic                                   parse_fail_valid_o,
    output fail_t                                  parse_fail_o,
    output logic                                   rec_valid_o,
    output record_t                                rec_o,
    input  logic                                   out_valid_i,
    output logic                                   out_ready_o,
    input  out_req_t                               out_i,
    output logic                                   out_done_valid_o,
    output out_done_t                              out_done_o,
    input  logic                                   flush_valid_i,
    input  logic       [       hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic       [hbv_pkg::MAX_CONTEXTS-1:0] idle_o,

    // Host memory
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output rd_req_t  rd_req_o,
    input  logic     rd_beat_valid_i,
    input  rd_beat_t rd_beat_i,
    output logic     rd_credit_o,
    output logic     wr_req_valid_o,
    input  logic     wr_req_ready_i,
    output wr_req_t  wr_req_o,
    output logic     wr_beat_valid_o,
    input  logic     wr_beat_ready_i,
    output wr_beat_t wr_beat_o,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i,

    // Load buffer and result stores
    input  logic   [hbv_pkg::MAX_CONTEXTS*hbv_pkg::LB_SLOTS-1:0] lb_valid_i,
    output logic                                                 lb_wr_valid_o,
    input  logic                                                 lb_wr_ready_i,
    output lb_wr_t                                               lb_wr_o,
    input  logic                                                 store_valid_i,
    input  store_t                                               store_i
);

  import hbv_pkg::*;

  localparam int unsigned NumEngines = 4;
  localparam int unsigned EngineW = 2;

  typedef logic [EngineW-1:0] engine_t;
  typedef logic [MAX_CONTEXTS-1:0] ctx_mask_t;

  function automatic ctx_mask_t round_robin(ctx_mask_t request, ctx_mask_t last);
    ctx_mask_t above;
    above = request & ~((last << 1) - 1'b1);
    if (above != '0) return above & (~above + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [CTX_W-1:0] onehot_index(ctx_mask_t onehot);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < MAX_CONTEXTS; i++) begin
      if (onehot[i]) index |= CTX_W'(i);
    end
    return index;
  endfunction

  function automatic ctx_mask_t engine_mask(logic [NumEngines-1:0] engines);
    return ctx_mask_t'(engines);
  endfunction

  ctx_mask_t flush_hit;

  always_comb begin
    flush_hit = '0;
    flush_hit[flush_ctx_i] = flush_valid_i;
  end

  // ENGINE SIGNALS
  logic [NumEngines-1:0] engine_start;
  logic [NumEngines-1:0] engine_busy;
  logic [NumEngines-1:0] engine_kill;
  logic [CTX_W-1:0] engine_ctx[NumEngines];
  logic [GEN_W-1:0] engine_gen[NumEngines];
  logic [NumEngines-1:0] req_want;
  logic [NumEngines-1:0] req_take;
  logic [AXI_ADDR_W-1:0] req_addr[NumEngines];
  logic [MSG_LEN_W-1:0] req_len[NumEngines];
  logic [NumEngines-1:0] beat_expect;
  logic [NumEngines-1:0] beat_route;
  logic [NumEngines-1:0] report_valid;
  logic [NumEngines-1:0] report_fail;
  hbv_status_e report_status[NumEngines];
  logic [NumEngines-1:0] report_take;
  logic [NumEngines-1:0] rec_want;
  logic [AXI_ADDR_W-1:0] rec_msg_addr[NumEngines];
  logic [MSG_LEN_W-1:0] rec_msg_len[NumEngines];
  logic [NumEngines-1:0] rec_take;
  logic [NumEngines-1:0] wr_valid;
  logic [LB_SLOT_W-1:0] wr_slot[NumEngines];
  logic [NumEngines-1:0] wr_sign;
  logic [NumEngines-1:0] wr_inf;
  fp_t wr_data[NumEngines];
  logic [NumEngines-1:0] wr_take;

  logic beat_valid;
  rd_beat_t beat_head;

  // PENDING COMMANDS
  logic alive_q;
  ctx_mask_t pend_valid_q;
  parse_cmd_t pend_q[MAX_CONTEXTS];
  ctx_mask_t failed_q;  // a failure was reported, further commands wait for the flush
  ctx_mask_t cmd_set;
  ctx_mask_t dispatch_clear;
  ctx_mask_t fail_set;
  logic cmd_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign parse_cmd_ready_o = alive_q && !pend_valid_q[parse_cmd_i.ctx];
  assign cmd_accept = parse_cmd_valid_i && parse_cmd_ready_o;

  always_comb begin
    cmd_set = '0;
    cmd_set[parse_cmd_i.ctx] = cmd_accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      failed_q     <= '0;
    end else begin
      pend_valid_q <= (pend_valid_q | cmd_set) & ~dispatch_clear & ~flush_hit;
      failed_q     <= (failed_q | fail_set) & ~flush_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_accept) pend_q[parse_cmd_i.ctx] <= parse_cmd_i;
  end

  // DISPATCH
  // A context runs one command at a time, so its commands finish in order.
  ctx_mask_t  ctx_engaged;
  ctx_mask_t  ctx_enabled;
  ctx_mask_t  dispatch_request;
  ctx_mask_t  dispatch_onehot;
  ctx_mask_t  dispatch_last_q;
  logic       dispatch_valid;
  engine_t    free_engine;
  logic       free_any;
  parse_cmd_t dispatch_cmd;

  always_comb begin
    ctx_engaged = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (engine_busy[e]) ctx_engaged[engine_ctx[e]] = 1'b1;
    end
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) ctx_enabled[c] = (c < Cfg.num_contexts);
  end

  always_comb begin
    free_any = 1'b0;
    free_engine = '0;
    for (int e = int'(NumEngines) - 1; e >= 0; e--) begin
      if (!engine_busy[e]) begin
        free_any = 1'b1;
        free_engine = engine_t'(e);
      end
    end
  end

  assign dispatch_request = pend_valid_q & ~ctx_engaged & ~failed_q & ~flush_hit & ctx_enabled;
  assign dispatch_onehot = round_robin(dispatch_request, dispatch_last_q);
  assign dispatch_valid = free_any && (dispatch_request != '0);
  assign dispatch_clear = dispatch_valid ? dispatch_onehot : '0;
  assign dispatch_cmd = pend_q[onehot_index(dispatch_onehot)];

  always_comb begin
    engine_start = '0;
    engine_start[free_engine] = dispatch_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dispatch_last_q <= '0;
    else if (dispatch_valid) dispatch_last_q <= dispatch_onehot;
  end

  // ENGINES
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    hbv_parse_engine #(
        .parse_cmd_t(parse_cmd_t)
    ) u_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (engine_start[e]),
        .start_cmd_i    (dispatch_cmd),
        .flush_valid_i  (flush_valid_i),
        .flush_ctx_i    (flush_ctx_i),
        .busy_o         (engine_busy[e]),
        .kill_o         (engine_kill[e]),
        .ctx_o          (engine_ctx[e]),
        .gen_o          (engine_gen[e]),
        .req_want_o     (req_want[e]),
        .req_addr_o     (req_addr[e]),
        .req_len_o      (req_len[e]),
        .req_take_i     (req_take[e]),
        .beat_expect_o  (beat_expect[e]),
        .beat_valid_i   (beat_route[e]),
        .beat_data_i    (beat_head.data),
        .beat_bytes_i   (beat_head.bytes),
        .beat_last_i    (beat_head.last),
        .beat_err_i     (beat_head.err),
        .report_valid_o (report_valid[e]),
        .report_fail_o  (report_fail[e]),
        .report_status_o(report_status[e]),
        .report_take_i  (report_take[e]),
        .rec_valid_o    (rec_want[e]),
        .rec_msg_addr_o (rec_msg_addr[e]),
        .rec_msg_len_o  (rec_msg_len[e]),
        .rec_take_i     (rec_take[e]),
        .wr_valid_o     (wr_valid[e]),
        .wr_slot_o      (wr_slot[e]),
        .wr_sign_o      (wr_sign[e]),
        .wr_inf_o       (wr_inf[e]),
        .wr_data_o      (wr_data[e]),
        .wr_take_i      (wr_take[e])
    );
  end

  // READ REQUESTS
  ctx_mask_t req_last_q;
  ctx_mask_t req_onehot;
  logic      req_pick;
  engine_t   req_engine;
  logic      rd_req_valid_q;
  rd_req_t   rd_req_q;

  assign req_onehot = round_robin(engine_mask(req_want & ~engine_kill), req_last_q);
  assign req_pick   = (req_onehot != '0) && (!rd_req_valid_q || rd_req_ready_i);
  assign req_engine = engine_t'(onehot_index(req_onehot));
  assign req_take   = req_pick ? NumEngines'(1) << req_engine : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      req_last_q     <= '0;
    end else if (req_pick) begin
      rd_req_valid_q <= 1'b1;
      req_last_q     <= req_onehot;
    end else if (rd_req_ready_i) begin
      rd_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_pick) begin
      rd_req_q.ctx    <= engine_ctx[req_engine];
      rd_req_q.gen    <= engine_gen[req_engine];
      rd_req_q.client <= CLIENT_PARSE;
      rd_req_q.addr   <= req_addr[req_engine];
      rd_req_q.len    <= req_len[req_engine];
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o = rd_req_q;

  // BEATS
  // Every beat is taken in the cycle it reaches the head, so one credit returns per beat.
  logic                            beat_fifo_ready;
  logic [$clog2(RD_CREDITS+1)-1:0] beat_count;
  logic                            rd_credit_q;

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
    for (int unsigned e = 0; e < NumEngines; e++) begin
      beat_route[e] = beat_valid && engine_busy[e] && beat_expect[e] && !engine_kill[e]
          && (engine_ctx[e] == beat_head.ctx) && (engine_gen[e] == beat_head.gen);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_credit_q <= 1'b0;
    else rd_credit_q <= beat_valid;
  end

  assign rd_credit_o = rd_credit_q;

  // REPORTS
  ctx_mask_t fail_last_q;
  ctx_mask_t fail_onehot;
  ctx_mask_t done_last_q;
  ctx_mask_t done_onehot;
  engine_t   fail_engine;
  engine_t   done_engine;
  logic      fail_valid_q;
  fail_t     fail_q;
  logic      done_valid_q;
  done_t     done_q;

  assign fail_onehot = round_robin(
      engine_mask(report_valid & report_fail & ~engine_kill), fail_last_q
  );
  assign done_onehot = round_robin(
      engine_mask(report_valid & ~report_fail & ~engine_kill), done_last_q
  );
  assign fail_engine = engine_t'(onehot_index(fail_onehot));
  assign done_engine = engine_t'(onehot_index(done_onehot));
  assign report_take = NumEngines'(fail_onehot | done_onehot);

  always_comb begin
    fail_set = '0;
    if (fail_onehot != '0) fail_set[engine_ctx[fail_engine]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      fail_last_q  <= '0;
      done_last_q  <= '0;
    end else begin
      fail_valid_q <= (fail_onehot != '0);
      done_valid_q <= (done_onehot != '0);
      if (fail_onehot != '0) fail_last_q <= fail_onehot;
      if (done_onehot != '0) done_last_q <= done_onehot;
    end
  end

  always_ff @(posedge clk_i) begin
    fail_q.ctx    <= engine_ctx[fail_engine];
    fail_q.gen    <= engine_gen[fail_engine];
    fail_q.status <= report_status[fail_engine];
    done_q.ctx    <= engine_ctx[done_engine];
    done_q.gen    <= engine_gen[done_engine];
  end

  assign parse_fail_valid_o = fail_valid_q;
  assign parse_fail_o = fail_q;
  assign parse_done_valid_o = done_valid_q;
  assign parse_done_o = done_q;

  // RECORD REPORTS
  // The job table always takes a record, so one engine is picked each cycle.
  ctx_mask_t rec_last_q;
  ctx_mask_t rec_onehot;
  engine_t   rec_engine;
  logic      rec_valid_q;
  record_t   rec_q;

  assign rec_onehot = round_robin(engine_mask(rec_want & ~engine_kill), rec_last_q);
  assign rec_engine = engine_t'(onehot_index(rec_onehot));
  assign rec_take   = NumEngines'(rec_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_last_q  <= '0;
    end else begin
      rec_valid_q <= (rec_onehot != '0);
      if (rec_onehot != '0) rec_last_q <= rec_onehot;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q.ctx      <= engine_ctx[rec_engine];
    rec_q.gen      <= engine_gen[rec_engine];
    rec_q.msg_addr <= rec_msg_addr[rec_engine];
    rec_q.msg_len  <= rec_msg_len[rec_engine];
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // LOAD-BUFFER WRITES
  logic      [NumEngines-1:0] wr_ready;
  ctx_mask_t                  wr_last_q;
  ctx_mask_t                  wr_onehot;
  logic                       wr_pick;
  engine_t                    wr_engine;
  logic                       lb_wr_valid_q;
  lb_wr_t                     lb_wr_q;

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      wr_ready[e] = wr_valid[e] && !engine_kill[e] && !lb_valid_i[{engine_ctx[e], wr_slot[e]}];
    end
  end

  assign wr_onehot = round_robin(engine_mask(wr_ready), wr_last_q);
  assign wr_pick   = (wr_onehot != '0) && (!lb_wr_valid_q || lb_wr_ready_i);
  assign wr_engine = engine_t'(onehot_index(wr_onehot));
  assign wr_take   = wr_pick ? NumEngines'(1) << wr_engine : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_wr_valid_q <= 1'b0;
      wr_last_q     <= '0;
    end else if (wr_pick) begin
      lb_wr_valid_q <= 1'b1;
      wr_last_q     <= wr_onehot;
    end else if (lb_wr_ready_i) begin
      lb_wr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_pick) begin
      lb_wr_q.ctx       <= engine_ctx[wr_engine];
      lb_wr_q.gen       <= engine_gen[wr_engine];
      lb_wr_q.slot      <= wr_slot[wr_engine];
      lb_wr_q.side_sign <= wr_sign[wr_engine];
      lb_wr_q.side_inf  <= wr_inf[wr_engine];
      lb_wr_q.data      <= wr_data[wr_engine];
    end
  end

  assign lb_wr_valid_o = lb_wr_valid_q;
  assign lb_wr_o = lb_wr_q;

  // RESULT ENCODER
  logic             out_ready;
  logic             out_busy;
  logic [CTX_W-1:0] out_ctx;

  hbv_parse_out #(
      .store_t   (store_t),
      .out_req_t (out_req_t),
      .out_done_t(out_done_t),
      .wr_req_t  (wr_req_t),
      .wr_beat_t (wr_beat_t),
      .wr_rsp_t  (wr_rsp_t)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .flush_valid_i   (flush_valid_i),
      .flush_ctx_i     (flush_ctx_i),
      .out_valid_i     (out_valid_i && alive_q),
      .out_ready_o     (out_ready),
      .out_i           (out_i),
      .out_done_valid_o(out_done_valid_o),
      .out_done_o      (out_done_o),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_i        (wr_rsp_i),
      .busy_o          (out_busy),
      .busy_ctx_o      (out_ctx)
  );

  assign out_ready_o = out_ready && alive_q;

  // IDLE
  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      idle_o[c] = !pend_valid_q[c] && !ctx_engaged[c];
      if (rd_req_valid_q && (rd_req_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (lb_wr_valid_q && (lb_wr_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (fail_valid_q && (fail_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (done_valid_q && (done_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (rec_valid_q && (rec_q.ctx == CTX_W'(c))) idle_o[c] = 1'b0;
      if (out_busy && (out_ctx == CTX_W'(c))) idle_o[c] = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_valid_i |-> beat_fifo_ready);
  a_beat_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid |-> (beat_head.client == CLIENT_PARSE) && (32'(beat_count) <= RD_CREDITS));
  a_beat_one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(beat_route));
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
  a_one_engine_per_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid |-> !ctx_engaged[onehot_index(
      dispatch_onehot
  )]);
  a_cmd_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      parse_cmd_valid_i && !parse_cmd_ready_o |=> parse_cmd_valid_i && $stable(
      parse_cmd_i
  ));
`endif

endmodule
