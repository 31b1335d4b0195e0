// Legendre lane: a request queue in front of a pool of Jacobi-symbol engines.
module hbv_fmul_leg #(
    parameter hbv_pkg::hbv_cfg_t Cfg        = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               leg_req_t  = hbv_pkg::hbv_leg_req_t,
    parameter type               leg_rsp_t  = hbv_pkg::hbv_leg_rsp_t,
    parameter type               fail_t     = hbv_pkg::hbv_fail_t,
    // Eight engines finish 256 symbols within about 24,500 cycles even when every run takes its
    // bound of 2 x 381 steps. The field unit takes these defaults, as do the layout's unit runs.
    parameter int unsigned       Engines    = 8,
    parameter int unsigned       QueueDepth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  leg_req_t                             req_i,
    output logic                                 ready_o,
    input  logic                                 flush_valid_i,
    input  logic     [       hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic                                 rsp_valid_o,
    output leg_rsp_t                             rsp_o,
    output logic                                 fail_valid_o,
    output fail_t                                fail_o,
    output logic     [hbv_pkg::MAX_CONTEXTS-1:0] idle_o
);

  import hbv_pkg::*;

  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned EngineW = $clog2(Engines);

  // REQUEST QUEUE
  // A flush clears the live bit of its context's entries, which then leave the head
  // without starting an engine.
  logic [  CTX_W-1:0] queue_ctx_q  [QueueDepth];
  logic [  GEN_W-1:0] queue_gen_q  [QueueDepth];
  fp_t                queue_value_q[QueueDepth];
  logic               queue_live_q [QueueDepth];
  logic [   PtrW-1:0] head_q;
  logic [   PtrW-1:0] tail_q;
  logic [ CountW-1:0] count_q;
  logic               push;
  logic               pop;
  logic               head_live;
  logic               engine_free;
  logic [EngineW-1:0] free_engine;
  logic               dispatch;

  assign ready_o = count_q != CountW'(QueueDepth);
  assign push = valid_i && ready_o;
  assign head_live = queue_live_q[head_q] && !(flush_valid_i && flush_ctx_i == queue_ctx_q[head_q]);
  assign dispatch = count_q != '0 && head_live && engine_free;
  assign pop = count_q != '0 && (dispatch || !head_live);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      for (int unsigned i = 0; i < QueueDepth; i++) queue_live_q[i] <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (flush_valid_i && queue_ctx_q[i] == flush_ctx_i) queue_live_q[i] <= 1'b0;
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
        queue_live_q[head_q] <= 1'b0;
      end
      if (push) begin
        tail_q <= next_ptr(tail_q);
        queue_live_q[tail_q] <= !(flush_valid_i && flush_ctx_i == req_i.ctx);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_ctx_q[tail_q]   <= req_i.ctx;
      queue_gen_q[tail_q]   <= req_i.gen;
      queue_value_q[tail_q] <= req_i.a;
    end
  end

  // ENGINES
  logic [Engines-1:0] engine_busy;
  logic [Engines-1:0] engine_done;
  logic [Engines-1:0] engine_residue;
  logic [Engines-1:0] engine_start;
  logic [Engines-1:0] engine_kill;
  logic [Engines-1:0] engine_ack;
  logic [CTX_W-1:0] engine_ctx_q[Engines];
  logic [GEN_W-1:0] engine_gen_q[Engines];

  always_comb begin
    engine_free = 1'b0;
    free_engine = '0;
    for (int unsigned e = 0; e < Engines; e++) begin
      if (!engine_busy[e] && !engine_free) begin
        engine_free = 1'b1;
        free_engine = EngineW'(e);
      end
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    assign engine_start[e] = dispatch && free_engine == EngineW'(unsigned'(e));
    assign engine_kill[e]  = engine_busy[e] && flush_valid_i && flush_ctx_i == engine_ctx_q[e];

    always_ff @(posedge clk_i) begin
      if (engine_start[e]) begin
        engine_ctx_q[e] <= queue_ctx_q[head_q];
        engine_gen_q[e] <= queue_gen_q[head_q];
      end
    end

    hbv_fmul_jacobi u_jacobi (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (engine_start[e]),
        .value_i  (queue_value_q[head_q]),
        .kill_i   (engine_kill[e]),
        .ack_i    (engine_ack[e]),
        .busy_o   (engine_busy[e]),
        .done_o   (engine_done[e]),
        .residue_o(engine_residue[e])
    );
  end

  // RESPONSE
  logic               granted;
  logic [EngineW-1:0] grant_engine;
  logic [Engines-1:0] ready_done;

  assign ready_done = engine_done & ~engine_kill;

  always_comb begin
    granted      = 1'b0;
    grant_engine = '0;
    for (int unsigned e = 0; e < Engines; e++) begin
      if (ready_done[e] && !granted) begin
        granted      = 1'b1;
        grant_engine = EngineW'(e);
      end
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : g_ack
    assign engine_ack[e] = granted && grant_engine == EngineW'(unsigned'(e));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o  <= 1'b0;
      fail_valid_o <= 1'b0;
    end else begin
      rsp_valid_o  <= granted;
      fail_valid_o <= granted && !engine_residue[grant_engine];
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_o.ctx     <= engine_ctx_q[grant_engine];
    rsp_o.gen     <= engine_gen_q[grant_engine];
    rsp_o.residue <= engine_residue[grant_engine];
    fail_o.ctx    <= engine_ctx_q[grant_engine];
    fail_o.gen    <= engine_gen_q[grant_engine];
    fail_o.status <= ST_NOT_ON_CURVE;
  end

  // IDLE PER CONTEXT
  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      idle_o[c] = !(rsp_valid_o && rsp_o.ctx == CTX_W'(c));
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (queue_live_q[i] && queue_ctx_q[i] == CTX_W'(c)) idle_o[c] = 1'b0;
      end
      for (int unsigned e = 0; e < Engines; e++) begin
        if (engine_busy[e] && engine_ctx_q[e] == CTX_W'(c)) idle_o[c] = 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_contexts <= MAX_CONTEXTS);
    assert (QueueDepth == 2 ** PtrW);
  end

  a_no_response_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |=> !(rsp_valid_o && rsp_o.ctx == $past(
      flush_ctx_i
  )));
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(QueueDepth));
  a_fail_with_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_valid_o |-> rsp_valid_o && !rsp_o.residue);
  a_dispatch_to_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> !engine_busy[free_engine]);

  // Every step takes at least one bit off the lengths of a and n together, so a run lasts at
  // most 2 x FP_BITS steps. The engine count rests on that bound.
  localparam int unsigned RunBound = 2 * FP_BITS + 2;

  for (genvar e = 0; e < Engines; e++) begin : g_run_bound
    int unsigned run_cycles;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) run_cycles <= 0;
      else if (engine_start[e] || !engine_busy[e]) run_cycles <= 0;
      else if (!engine_done[e]) run_cycles <= run_cycles + 1;
    end

    a_run_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) run_cycles <= RunBound);
  end
`endif

endmodule
