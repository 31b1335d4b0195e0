// Linear lane: modular add, subtract, small multiples, moves, loads, stores and flags.
module hbv_fmul_lin #(
    parameter hbv_pkg::hbv_cfg_t Cfg       = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               lin_req_t = hbv_pkg::hbv_lin_req_t,
    parameter type               wb_t      = hbv_pkg::hbv_wb_t,
    parameter type               store_t   = hbv_pkg::hbv_store_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  lin_req_t req_i,
    output logic     wb_valid_o,
    output wb_t      wb_o,
    output logic     store_valid_o,
    output store_t   store_o
);

  import hbv_pkg::*;

  // Stage 1 holds the request, stage 2 the raw value below 8 p, stage 3 a value below 2 p
  // and stage 4 the write-back. Each stage has one carry chain.
  localparam int unsigned Stages = LIN_LAT;
  localparam fp_t TWO_P = P << 1;
  localparam fp_t FOUR_P = P << 2;
  localparam fp_t SIX_P = TWO_P + FOUR_P;
  localparam fp_t P_HALF_P = P + HALF_P;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [GEN_W-1:0]  gen;
    hbv_lin_op_e       op;
    hbv_opnd_t         dst;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    logic              flag_and;
    logic              sel;
    logic              sel_b;
    logic [3:0]        truth;
    logic              side_sign;
    logic              side_inf;
  } control_t;

  // CONTROL PIPELINE
  logic     valid_q    [1:Stages-1];
  control_t control_q  [1:Stages-1];
  control_t control_in;

  assign control_in = '{
          ctx: req_i.ctx,
          gen: req_i.gen,
          op: req_i.op,
          dst: req_i.dst,
          cond: req_i.cond,
          flag_dst: req_i.flag_dst,
          flag_and: req_i.flag_and,
          sel: req_i.sel,
          sel_b: req_i.sel_b,
          truth: req_i.truth,
          side_sign: req_i.side_sign,
          side_inf: req_i.side_inf
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s < Stages; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[1] <= valid_i;
      for (int unsigned s = 2; s < Stages; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    control_q[1] <= control_in;
    for (int unsigned s = 2; s < Stages; s++) control_q[s] <= control_q[s-1];
  end

  // STAGE 1: LANE INPUT
  fp_t a_q;
  fp_t b_q;

  always_ff @(posedge clk_i) begin
    a_q <= req_i.a;
    b_q <= req_i.b;
  end

  // STAGE 2: RAW VALUE
  // a - b is formed as a + ~b + p + 1 through one carry-save row, so it is never negative.
  fp_t  save_sum;
  fp_t  save_carry;
  fp_t  add_a;
  fp_t  add_b;
  logic add_carry;
  fp_t  raw;
  fp_t  raw_q;
  logic equal_q;

  assign save_sum   = a_q ^ ~b_q ^ P;
  assign save_carry = ((a_q & ~b_q) | (a_q & P) | (~b_q & P)) << 1;

  always_comb begin
    add_a     = '0;
    add_b     = '0;
    add_carry = 1'b0;
    case (control_q[1].op)
      LIN_ADD: begin
        add_a = a_q;
        add_b = b_q;
      end
      LIN_SUB: begin
        add_a     = save_sum;
        add_b     = save_carry;
        add_carry = 1'b1;
      end
      LIN_NEG: begin
        add_a     = P;
        add_b     = ~a_q;
        add_carry = 1'b1;
      end
      LIN_X2:  add_a = a_q << 1;
      LIN_X3: begin
        add_a = a_q;
        add_b = a_q << 1;
      end
      LIN_X4:  add_a = a_q << 2;
      LIN_X8:  add_a = a_q << 3;
      LIN_SEL: add_a = control_q[1].sel ? a_q : b_q;
      default: add_a = a_q;
    endcase
  end

  // Every raw value is below 8 p, which fits in 384 bits.
  hbv_fmul_add u_raw (
      .a_i    (add_a),
      .b_i    (add_b),
      .carry_i(add_carry),
      .sum_o  (raw)
  );

  always_ff @(posedge clk_i) begin
    raw_q   <= raw;
    equal_q <= a_q == b_q;
  end

  // STAGE 3: BELOW 2 P
  fp_t  minus_two_p;
  fp_t  minus_four_p;
  fp_t  minus_six_p;
  logic above_two_p;
  logic above_four_p;
  logic above_six_p;
  fp_t  half_q;
  logic equal_half_q;

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_two_p (
      .a_i    ({1'b0, raw_q}),
      .b_i    ({1'b0, ~TWO_P}),
      .carry_i(1'b1),
      .sum_o  ({above_two_p, minus_two_p})
  );

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_four_p (
      .a_i    ({1'b0, raw_q}),
      .b_i    ({1'b0, ~FOUR_P}),
      .carry_i(1'b1),
      .sum_o  ({above_four_p, minus_four_p})
  );

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_six_p (
      .a_i    ({1'b0, raw_q}),
      .b_i    ({1'b0, ~SIX_P}),
      .carry_i(1'b1),
      .sum_o  ({above_six_p, minus_six_p})
  );

  always_ff @(posedge clk_i) begin
    half_q <= above_six_p ? minus_six_p : above_four_p ? minus_four_p :
        above_two_p ? minus_two_p : raw_q;
    equal_half_q <= equal_q;
  end

  // STAGE 4: BELOW P, FLAGS AND WRITE-BACK
  control_t output_control;
  fp_t      minus_p;
  logic     above_p;
  fp_t      result;
  logic     condition;
  logic     flag_value;
  logic     previous_q;  // condition of the previous slot

  assign output_control = control_q[Stages-1];

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_p (
      .a_i    ({1'b0, half_q}),
      .b_i    ({1'b0, ~P}),
      .carry_i(1'b1),
      .sum_o  ({above_p, minus_p})
  );

  always_comb begin
    result = above_p ? minus_p : half_q;
    case (output_control.cond)
      COND_ZERO: condition = (half_q == '0) || (half_q == P);
      COND_ODD:  condition = half_q[0] ^ above_p;
      COND_HIGH: condition = above_p ? (half_q > P_HALF_P) : (half_q > HALF_P);
      COND_EQ:   condition = equal_half_q;
      COND_SIGN: condition = output_control.side_sign;
      COND_INF:  condition = output_control.side_inf;
      default:   condition = 1'b0;
    endcase
    if (output_control.op == LIN_FLAG) begin
      flag_value = output_control.truth[{output_control.sel, output_control.sel_b}];
    end else begin
      flag_value = condition && (previous_q || !output_control.flag_and);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q    <= 1'b0;
      wb_valid_o    <= 1'b0;
      store_valid_o <= 1'b0;
    end else begin
      if (valid_q[Stages-1]) previous_q <= condition;
      wb_valid_o    <= valid_q[Stages-1];
      store_valid_o <= valid_q[Stages-1] && output_control.op == LIN_STORE;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_o.ctx        <= output_control.ctx;
    wb_o.wr         <= !(output_control.op inside {LIN_STORE, LIN_FLAG});
    wb_o.dst        <= output_control.dst.index[REG_W-1:0];
    wb_o.data       <= result;
    wb_o.flag_wr    <= output_control.op == LIN_FLAG || output_control.cond != COND_NONE;
    wb_o.flag_dst   <= output_control.flag_dst;
    wb_o.flag_value <= flag_value;
    store_o.ctx     <= output_control.ctx;
    store_o.gen     <= output_control.gen;
    store_o.dst     <= output_control.dst;
    store_o.data    <= result;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_contexts <= MAX_CONTEXTS);
  end

  a_result_below_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_o |-> wb_o.data < P);
  a_store_has_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid_o |-> wb_valid_o && !wb_o.wr);
`endif

endmodule
