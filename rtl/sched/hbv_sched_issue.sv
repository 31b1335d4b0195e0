// Scheduler lane issue: arbiters, lane sequencers, Legendre and barrier issue, bank claims.
module hbv_sched_issue
  import hbv_pkg::*;
  import hbv_sched_pkg::*;
#(
    parameter int unsigned AgeLimit = 8,
    parameter int unsigned HoldLimit = 16,
    parameter type mul_issue_t = hbv_mul_issue_t,
    parameter type lin_issue_t = hbv_lin_issue_t,
    parameter type leg_issue_t = hbv_leg_issue_t,
    parameter type barrier_t = hbv_barrier_t
) (
    input logic clk_i,
    input logic rst_ni,

    // readiness and heads of the contexts
    input logic     [      MAX_CONTEXTS-1:0]                ready_mul_i,
    input logic     [      MAX_CONTEXTS-1:0]                ready_lin_i,
    input logic     [      MAX_CONTEXTS-1:0]                depend_lin_i,
    input logic     [      MAX_CONTEXTS-1:0]                ready_leg_i,
    input logic     [      MAX_CONTEXTS-1:0]                ready_barrier_i,
    input logic     [      MAX_CONTEXTS-1:0]                flush_hot_i,
    input logic     [      MAX_CONTEXTS-1:0]                pop_i,
    input hbv_mop_t [      MAX_CONTEXTS-1:0]                head_i,
    input logic     [      MAX_CONTEXTS-1:0][NUM_BANKS-1:0] head_banks_i,
    input logic     [      MAX_CONTEXTS-1:0][NUM_FLAGS-1:0] flags_i,
    input logic     [MAX_CONTEXTS*GEN_W-1:0]                ctx_gen_i,

    // grants and lane state
    output logic            [MAX_CONTEXTS-1:0] grant_mul_o,
    output logic            [MAX_CONTEXTS-1:0] grant_lin_o,
    output logic            [MAX_CONTEXTS-1:0] leg_sent_o,
    output logic            [MAX_CONTEXTS-1:0] leg_take_o,
    output logic            [MAX_CONTEXTS-1:0] leg_held_o,
    output logic            [MAX_CONTEXTS-1:0] barrier_take_o,
    output logic            [MAX_CONTEXTS-1:0] barrier_held_o,
    output logic                               mul_active_o,
    output logic            [       CTX_W-1:0] mul_ctx_o,
    output logic                               mul_emit_o,
    output hbv_sched_slot_t                    mul_slot_o,
    output logic                               lin_active_o,
    output logic            [       CTX_W-1:0] lin_ctx_o,
    output logic                               lin_emit_o,
    output hbv_sched_slot_t                    lin_slot_o,
    output logic                               lin_store_o,     // the linear lane holds a store
    output logic            [   NUM_BANKS-1:0] claim_o,

    // lane issue
    output logic       mul_issue_valid_o,
    output mul_issue_t mul_issue_o,
    output logic       lin_issue_valid_o,
    output lin_issue_t lin_issue_o,
    output logic       leg_issue_valid_o,
    input  logic       leg_ready_i,
    output leg_issue_t leg_issue_o,
    output logic       barrier_valid_o,
    input  logic       barrier_ready_i,
    output barrier_t   barrier_o,
    output logic       perf_mul_issue_o,
    output logic       perf_lin_issue_o
);

  localparam int unsigned HoldW = $clog2(HoldLimit + 1);

  // LANE STATE
  logic [MAX_CONTEXTS-1:0] grant_mul;
  logic [MAX_CONTEXTS-1:0] grant_lin;
  logic [MAX_CONTEXTS-1:0] grant_leg;
  logic [MAX_CONTEXTS-1:0] grant_barrier;
  logic [MAX_CONTEXTS-1:0] leg_take;
  logic [MAX_CONTEXTS-1:0] leg_sent;
  logic [MAX_CONTEXTS-1:0] barrier_take;
  logic [MAX_CONTEXTS-1:0] leg_held;
  logic [MAX_CONTEXTS-1:0] barrier_held;
  logic mul_free;
  logic lin_free;
  logic mul_active;
  logic lin_active;
  logic [CTX_W-1:0] mul_ctx;
  logic [CTX_W-1:0] lin_ctx;
  // Each lane uses only the fields of an operation and a slot that its issue carries.
  /* verilator lint_off UNUSEDSIGNAL */
  hbv_mop_t mul_mop;
  hbv_mop_t lin_mop;
  logic mul_emit;
  logic lin_emit;
  hbv_sched_slot_t mul_issue_slot;
  hbv_sched_slot_t lin_issue_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  hbv_mop_t mul_grant_mop;
  hbv_mop_t lin_grant_mop;
  logic [CTX_W-1:0] mul_grant_ctx;
  logic [CTX_W-1:0] lin_grant_ctx;
  logic [MAX_CONTEXTS-1:0][HoldW-1:0] hold_q;
  logic [MAX_CONTEXTS-1:0][HoldW-1:0] hold_d;
  logic [NUM_BANKS-1:0] claim_q;
  logic [NUM_BANKS-1:0] claim_d;
  logic leg_valid_q;
  logic leg_sent_q;  // taken, operand read pending
  logic [CTX_W-1:0] leg_ctx_q;
  logic barrier_valid_q;
  logic [CTX_W-1:0] barrier_ctx_q;

  function automatic logic [CTX_W-1:0] encode(logic [MAX_CONTEXTS-1:0] onehot);
    logic [CTX_W-1:0] result;
    result = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) if (onehot[c]) result |= CTX_W'(unsigned'(c));
    return result;
  endfunction

  function automatic hbv_mop_t head_of(hbv_mop_t [MAX_CONTEXTS-1:0] heads,
                                       logic [MAX_CONTEXTS-1:0] onehot);
    hbv_mop_t result;
    result = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) if (onehot[c]) result |= heads[c];
    return result;
  endfunction

  // CONTEXTS HELD BY AN ISSUE
  assign leg_held = ctx_decode(leg_ctx_q, leg_valid_q);
  assign barrier_held = ctx_decode(barrier_ctx_q, barrier_valid_q);

  // LANE ARBITERS
  hbv_sched_arbiter #(
      .Requesters(MAX_CONTEXTS),
      .AgeLimit  (AgeLimit)
  ) u_mul_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready_mul_i & ~flush_hot_i),
      .enable_i (mul_free),
      .clear_i  (flush_hot_i),
      .grant_o  (grant_mul)
  );

  hbv_sched_arbiter #(
      .Requesters(MAX_CONTEXTS),
      .AgeLimit  (AgeLimit)
  ) u_lin_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready_lin_i & ~flush_hot_i),
      .enable_i (lin_free),
      .clear_i  (flush_hot_i),
      .grant_o  (grant_lin)
  );

  assign mul_grant_mop = head_of(head_i, grant_mul);
  assign lin_grant_mop = head_of(head_i, grant_lin);
  assign mul_grant_ctx = encode(grant_mul);
  assign lin_grant_ctx = encode(grant_lin);

  // LANE SEQUENCERS
  hbv_sched_seq u_mul_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .grant_i    (grant_mul != '0),
      .grant_ctx_i(mul_grant_ctx),
      .grant_mop_i(mul_grant_mop),
      .free_o     (mul_free),
      .active_o   (mul_active),
      .ctx_o      (mul_ctx),
      .mop_o      (mul_mop),
      .emit_o     (mul_emit),
      .slot_o     (mul_issue_slot)
  );

  hbv_sched_seq u_lin_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .grant_i    (grant_lin != '0),
      .grant_ctx_i(lin_grant_ctx),
      .grant_mop_i(lin_grant_mop),
      .free_o     (lin_free),
      .active_o   (lin_active),
      .ctx_o      (lin_ctx),
      .mop_o      (lin_mop),
      .emit_o     (lin_emit),
      .slot_o     (lin_issue_slot)
  );

  // FLUSH DURING A LINEAR OPERATION
  // The rest of an operation granted before its context's flush still issues, so that its
  // write-backs release the scoreboard. The flush has cleared the context's load-buffer slots, so a
  // LOAD among those slots reads constant entry 0 instead, and so does a pair-store LOAD. A STORE
  // to the pair store carries the previous generation, which the operand store drops.
  logic lin_flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lin_flushed_q <= 1'b0;
    else if (grant_lin != '0) lin_flushed_q <= 1'b0;
    else if (lin_active && flush_hot_i[lin_ctx]) lin_flushed_q <= 1'b1;
  end

  // ISSUE TO THE OPERAND STORE
  always_comb begin
    mul_issue_o          = '0;
    mul_issue_o.ctx      = mul_ctx;
    mul_issue_o.op       = hbv_mul_op_e'(mul_issue_slot.op[2:0]);
    mul_issue_o.wr       = mul_issue_slot.wr;
    mul_issue_o.dst      = mul_issue_slot.dst.index[REG_W-1:0];
    mul_issue_o.cond     = mul_issue_slot.flag_wr ? mul_mop.cond : COND_NONE;
    mul_issue_o.flag_dst = mul_mop.flag_dst;
    mul_issue_o.src_a    = mul_issue_slot.src_a;
    mul_issue_o.src_b    = mul_issue_slot.src_b;
  end

  always_comb begin
    lin_issue_o          = '0;
    lin_issue_o.ctx      = lin_ctx;
    lin_issue_o.gen      = ctx_gen_i[lin_ctx*GEN_W+:GEN_W];
    lin_issue_o.op       = hbv_lin_op_e'(lin_issue_slot.op);
    lin_issue_o.dst      = lin_issue_slot.dst;
    lin_issue_o.cond     = lin_issue_slot.flag_wr ? lin_mop.cond : COND_NONE;
    lin_issue_o.flag_dst = lin_mop.flag_dst;
    lin_issue_o.flag_and = lin_issue_slot.flag_and && lin_issue_slot.flag_wr;
    lin_issue_o.sel      = flags_i[lin_ctx][lin_mop.flag_a];
    lin_issue_o.sel_b    = flags_i[lin_ctx][lin_mop.flag_b];
    lin_issue_o.truth    = lin_mop.truth;
    lin_issue_o.src_a    = lin_issue_slot.src_a;
    lin_issue_o.src_b    = lin_issue_slot.src_b;
    if (lin_flushed_q && lin_issue_slot.src_a.space inside {SPACE_LB, SPACE_PAIR}) begin
      lin_issue_o.src_a = '{space: SPACE_CONST, index: '0};
    end
    if (lin_flushed_q && lin_issue_slot.dst.space == SPACE_PAIR) lin_issue_o.gen -= 1'b1;
  end

  assign mul_issue_valid_o = mul_emit;
  assign lin_issue_valid_o = lin_emit;
  assign perf_mul_issue_o  = mul_emit;
  assign perf_lin_issue_o  = lin_emit;

  // LEGENDRE ISSUE
  // The operand store may read a Legendre operand some cycles after it takes the issue, and
  // it holds leg_ready_i low until then. The head therefore leaves its queue only when ready
  // returns, so nothing later in the context can overwrite the operand before the read.
  assign leg_sent = leg_held & {MAX_CONTEXTS{leg_valid_q && !leg_sent_q && leg_ready_i}};
  assign leg_take = leg_held & {MAX_CONTEXTS{leg_sent_q && leg_ready_i}};

  hbv_sched_arbiter #(
      .Requesters(MAX_CONTEXTS),
      .AgeLimit  (AgeLimit)
  ) u_leg_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready_leg_i & ~flush_hot_i & ~leg_held),
      .enable_i (!leg_valid_q || (leg_sent_q && leg_ready_i)),
      .clear_i  (flush_hot_i),
      .grant_o  (grant_leg)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leg_valid_q <= 1'b0;
      leg_sent_q  <= 1'b0;
      leg_ctx_q   <= '0;
    end else if (grant_leg != '0) begin
      leg_valid_q <= 1'b1;
      leg_sent_q  <= 1'b0;
      leg_ctx_q   <= encode(grant_leg);
    end else if (leg_valid_q && (flush_hot_i[leg_ctx_q] || (leg_sent_q && leg_ready_i))) begin
      leg_valid_q <= 1'b0;
      leg_sent_q  <= 1'b0;
    end else if (leg_valid_q && leg_ready_i) begin
      leg_sent_q <= 1'b1;
    end
  end

  always_comb begin
    leg_issue_o       = '0;
    leg_issue_o.ctx   = leg_ctx_q;
    leg_issue_o.gen   = ctx_gen_i[leg_ctx_q*GEN_W+:GEN_W];
    leg_issue_o.src_a = head_i[leg_ctx_q].src_a;
  end

  assign leg_issue_valid_o = leg_valid_q && !leg_sent_q;

  // BARRIERS
  assign barrier_take = barrier_held & {MAX_CONTEXTS{barrier_ready_i}};

  hbv_sched_arbiter #(
      .Requesters(MAX_CONTEXTS),
      .AgeLimit  (AgeLimit)
  ) u_barrier_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready_barrier_i & ~flush_hot_i & ~barrier_held),
      .enable_i (!barrier_valid_q || barrier_ready_i),
      .clear_i  (flush_hot_i),
      .grant_o  (grant_barrier)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_valid_q <= 1'b0;
      barrier_ctx_q   <= '0;
    end else if (grant_barrier != '0) begin
      barrier_valid_q <= 1'b1;
      barrier_ctx_q   <= encode(grant_barrier);
    end else if (barrier_valid_q && (barrier_ready_i || flush_hot_i[barrier_ctx_q])) begin
      barrier_valid_q <= 1'b0;
    end
  end

  always_comb begin
    barrier_o        = '0;
    barrier_o.ctx    = barrier_ctx_q;
    barrier_o.fail   = (head_i[barrier_ctx_q].op == MOP_FAIL);
    barrier_o.status = head_i[barrier_ctx_q].status;
  end

  assign barrier_valid_o = barrier_valid_q;

  // BANK CLAIMS
  // A linear head that waits HoldLimit cycles with its operands ready claims its destination
  // banks, and multiply operations that write a claimed bank wait until it has issued. Without
  // this, independent products of other contexts could take the bank every cycle forever.
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_hold
    always_comb begin
      hold_d[c] = hold_q[c];
      if (pop_i[c] || flush_hot_i[c]) hold_d[c] = '0;
      else if (depend_lin_i[c] && hold_q[c] != HoldW'(HoldLimit)) hold_d[c] = hold_q[c] + 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) hold_q[c] <= '0;
      else hold_q[c] <= hold_d[c];
    end
  end

  always_comb begin
    claim_d = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (hold_d[c] == HoldW'(HoldLimit)) claim_d |= head_banks_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) claim_q <= '0;
    else claim_q <= claim_d;
  end

  // STATE TO THE CONTEXT TABLE
  assign grant_mul_o    = grant_mul;
  assign grant_lin_o    = grant_lin;
  assign leg_sent_o     = leg_sent;
  assign leg_take_o     = leg_take;
  assign leg_held_o     = leg_held;
  assign barrier_take_o = barrier_take;
  assign barrier_held_o = barrier_held;
  assign mul_active_o   = mul_active;
  assign mul_ctx_o      = mul_ctx;
  assign mul_emit_o     = mul_emit;
  assign mul_slot_o     = mul_issue_slot;
  assign lin_active_o   = lin_active;
  assign lin_ctx_o      = lin_ctx;
  assign lin_emit_o     = lin_emit;
  assign lin_slot_o     = lin_issue_slot;
  assign lin_store_o    = lin_active && lin_mop.op inside {MOP_STORE, MOP_FP2_STORE};
  assign claim_o        = claim_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_lane_per_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_mul & grant_lin) == '0);

  a_leg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leg_valid_q && !leg_sent_q && !leg_ready_i && !flush_hot_i[leg_ctx_q] |=>
          leg_valid_q && $stable(
      leg_issue_o
  ));
  a_barrier_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_valid_q && !barrier_ready_i && !flush_hot_i[barrier_ctx_q] |=>
          barrier_valid_q && $stable(
      barrier_o
  ));

  // Contexts flushed since their last linear grant
  logic [MAX_CONTEXTS-1:0] after_flush_q;
  logic                    pair_read;
  logic                    pair_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) after_flush_q <= '0;
    else after_flush_q <= (after_flush_q | flush_hot_i) & ~grant_lin;
  end

  assign pair_read = lin_issue_o.op == LIN_LOAD && lin_issue_o.src_a.space == SPACE_PAIR;
  assign pair_write = lin_issue_o.op == LIN_STORE && lin_issue_o.dst.space == SPACE_PAIR
      && lin_issue_o.gen == ctx_gen_i[lin_issue_o.ctx*GEN_W+:GEN_W];

  a_no_pair_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lin_issue_valid_o && after_flush_q[lin_issue_o.ctx] |-> !pair_read && !pair_write);
`endif

endmodule
