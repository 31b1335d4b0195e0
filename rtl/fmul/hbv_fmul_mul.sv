// Multiply lane: modular pre-adder, Montgomery product and native Fp2 combination.
module hbv_fmul_mul #(
    parameter hbv_pkg::hbv_cfg_t Cfg       = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               mul_req_t = hbv_pkg::hbv_mul_req_t,
    parameter type               wb_t      = hbv_pkg::hbv_wb_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  mul_req_t req_i,
    output logic     wb_valid_o,
    output wb_t      wb_o
);

  import hbv_pkg::*;

  // Register cut-sets from the lane input to the write-back, 24 on every forward path:
  //   1 input, 2-3 pre-adder, 4-9 product T, 10 Fp2 combine, 11-16 m, 17-22 m p,
  //   23 (T + m p) / R, 24 correction and flags.
  // The high half of T waits in a 12-register delay line beside the two reduction products.
  localparam int unsigned Stages = MUL_LAT;
  localparam int unsigned StageProduct = 9;
  localparam int unsigned StageSum = 23;
  localparam int unsigned Delay = 12;
  localparam int unsigned WideW = 2 * FP_W;

  localparam fp_t TWO_P = P << 1;
  localparam fp_t P_HALF_P = P + HALF_P;
  localparam fp_t TWO_P_HALF_P = TWO_P + HALF_P;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    hbv_mul_op_e       op;
    logic              wr;
    logic [REG_W-1:0]  dst;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
  } control_t;

  // CONTROL PIPELINE
  logic     valid_q    [1:Stages];
  control_t control_q  [1:Stages];
  control_t control_in;

  assign control_in = '{
          ctx: req_i.ctx,
          op: req_i.op,
          wr: req_i.wr,
          dst: req_i.dst,
          cond: req_i.cond,
          flag_dst: req_i.flag_dst
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s <= Stages; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[1] <= valid_i;
      for (int unsigned s = 2; s <= Stages; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    control_q[1] <= control_in;
    for (int unsigned s = 2; s <= Stages; s++) control_q[s] <= control_q[s-1];
  end

  // STAGE 1: LANE INPUT
  // Decode the stage 2 selects from the request here, because each one steers hundreds of bits
  // and a decode behind the control register was on the latest paths of the whole chip.
  fp_t  a_q;
  fp_t  b_q;
  logic hold_low_q;  // FP2_LO operands are held
  logic hold_high_q;  // FP2_HI cross sums are held
  logic pick_sd_q;
  logic pick_dbl_q;
  logic pick_cross_q;

  always_ff @(posedge clk_i) begin
    a_q          <= req_i.a;
    b_q          <= req_i.b;
    pick_sd_q    <= req_i.op == MUL_SD;
    pick_dbl_q   <= req_i.op == MUL_DBL;
    pick_cross_q <= req_i.op == MUL_FP2_CROSS;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_low_q  <= 1'b0;
      hold_high_q <= 1'b0;
    end else begin
      hold_low_q  <= valid_i && req_i.op == MUL_FP2_LO;
      hold_high_q <= valid_i && req_i.op == MUL_FP2_HI;
    end
  end

  // STAGE 2: PRE-ADDER SUMS
  fp_t  sum_ab;
  fp_t  diff_ab;
  logic diff_carry;
  fp_t  cross_a;
  fp_t  cross_b;
  fp_t  held_a_q;  // a0 of the Fp2 multiply
  fp_t  held_b_q;
  fp_t  cross_a_q;  // a0 + a1, unreduced
  fp_t  cross_b_q;
  fp_t  raw_x_q;
  fp_t  raw_y_q;
  logic reduce_x_q;  // raw x may reach p
  logic lift_y_q;  // raw y is negative

  // Sums of two values below p never carry out of 384 bits.
  hbv_fmul_add u_sum_ab (
      .a_i    (a_q),
      .b_i    (b_q),
      .carry_i(1'b0),
      .sum_o  (sum_ab)
  );

  hbv_fmul_add u_cross_a (
      .a_i    (held_a_q),
      .b_i    (a_q),
      .carry_i(1'b0),
      .sum_o  (cross_a)
  );

  hbv_fmul_add u_cross_b (
      .a_i    (held_b_q),
      .b_i    (b_q),
      .carry_i(1'b0),
      .sum_o  (cross_b)
  );

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_diff_ab (
      .a_i    ({1'b0, a_q}),
      .b_i    ({1'b0, ~b_q}),
      .carry_i(1'b1),
      .sum_o  ({diff_carry, diff_ab})
  );

  always_ff @(posedge clk_i) begin
    if (hold_low_q) begin
      held_a_q <= a_q;
      held_b_q <= b_q;
    end
    if (hold_high_q) begin
      cross_a_q <= cross_a;
      cross_b_q <= cross_b;
    end
  end

  always_ff @(posedge clk_i) begin
    reduce_x_q <= pick_sd_q || pick_dbl_q;
    lift_y_q   <= pick_sd_q && !diff_carry;
    if (pick_sd_q) begin
      raw_x_q <= sum_ab;
      raw_y_q <= diff_ab;
    end else if (pick_dbl_q) begin
      raw_x_q <= a_q << 1;
      raw_y_q <= b_q;
    end else if (pick_cross_q) begin
      raw_x_q <= cross_a_q;
      raw_y_q <= cross_b_q;
    end else begin
      raw_x_q <= a_q;
      raw_y_q <= b_q;
    end
  end

  // STAGE 3: PRE-ADDER CORRECTION
  fp_t  x_minus_p;
  logic x_carry;
  fp_t  y_plus_p;
  fp_t  x_q;
  fp_t  y_q;

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_reduce_x (
      .a_i    ({1'b0, raw_x_q}),
      .b_i    ({1'b0, ~P}),
      .carry_i(1'b1),
      .sum_o  ({x_carry, x_minus_p})
  );

  hbv_fmul_add u_lift_y (
      .a_i    (raw_y_q),
      .b_i    (P),
      .carry_i(1'b0),
      .sum_o  (y_plus_p)
  );

  always_ff @(posedge clk_i) begin
    x_q <= (reduce_x_q && x_carry) ? x_minus_p : raw_x_q;
    y_q <= lift_y_q ? y_plus_p : raw_y_q;
  end

  // STAGES 4-9: PRODUCT
  logic [WideW-1:0] product;

  hbv_fmul_kara u_product (
      .clk_i(clk_i),
      .x_i  (x_q),
      .y_i  (y_q),
      .z_o  (product)
  );

  // STAGE 10: FP2 COMBINATION
  // The real half a0 b0 - a1 b1 is lifted by p R to stay positive, which adds exactly p to
  // the reduced value and is removed by the correction.
  logic             take_low_q;  // FP2_LO product is held
  logic             take_both_q;  // FP2_HI sum is held
  logic             pick_real_q;
  logic             pick_cross_part_q;
  logic [WideW-1:0] low_q;  // a0 b0
  logic [WideW-1:0] low_lifted_q;  // a0 b0 + p R
  logic [WideW-1:0] both_q;  // a0 b0 + a1 b1
  logic [WideW-1:0] low_lifted;
  logic [WideW-1:0] real_part;
  logic [WideW-1:0] both;
  logic [WideW-1:0] cross_part;
  logic [WideW-1:0] combined_q;

  assign low_lifted[FP_W-1:0] = product[FP_W-1:0];

  // Decode the combine selects one stage early, as at the lane input, because each one steers
  // 768 bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_low_q  <= 1'b0;
      take_both_q <= 1'b0;
    end else begin
      take_low_q  <= valid_q[StageProduct-1] && control_q[StageProduct-1].op == MUL_FP2_LO;
      take_both_q <= valid_q[StageProduct-1] && control_q[StageProduct-1].op == MUL_FP2_HI;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_real_q       <= control_q[StageProduct-1].op == MUL_FP2_HI;
    pick_cross_part_q <= control_q[StageProduct-1].op == MUL_FP2_CROSS;
  end

  // Every combined value stays below 2^766, so no carry leaves these adders.
  hbv_fmul_add u_lift_low (
      .a_i    (product[WideW-1:FP_W]),
      .b_i    (P),
      .carry_i(1'b0),
      .sum_o  (low_lifted[WideW-1:FP_W])
  );

  hbv_fmul_add #(
      .Width(WideW)
  ) u_real (
      .a_i    (low_lifted_q),
      .b_i    (~product),
      .carry_i(1'b1),
      .sum_o  (real_part)
  );

  hbv_fmul_add #(
      .Width(WideW)
  ) u_both (
      .a_i    (low_q),
      .b_i    (product),
      .carry_i(1'b0),
      .sum_o  (both)
  );

  hbv_fmul_add #(
      .Width(WideW)
  ) u_cross (
      .a_i    (product),
      .b_i    (~both_q),
      .carry_i(1'b1),
      .sum_o  (cross_part)
  );

  always_ff @(posedge clk_i) begin
    if (take_low_q) begin
      low_q        <= product;
      low_lifted_q <= low_lifted;
    end
    if (take_both_q) begin
      both_q <= both;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_real_q) combined_q <= real_part;
    else if (pick_cross_part_q) combined_q <= cross_part;
    else combined_q <= product;
  end

  // STAGES 11-16: M = (T MOD R) P' MOD R
  // Only the low half of this product is m, and synthesis trims the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideW-1:0] m_product;
  /* verilator lint_on UNUSEDSIGNAL */

  hbv_fmul_kara u_m (
      .clk_i(clk_i),
      .x_i  (combined_q[FP_W-1:0]),
      .y_i  (P_NEG_INV),
      .z_o  (m_product)
  );

  // STAGES 17-22: M P
  // The low half of m p only sets the carry, which the delay line already holds.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideW-1:0] mp_product;
  /* verilator lint_on UNUSEDSIGNAL */

  hbv_fmul_kara u_mp (
      .clk_i(clk_i),
      .x_i  (m_product[FP_W-1:0]),
      .y_i  (P),
      .z_o  (mp_product)
  );

  // T HIGH HALF DELAY
  // T + m p is a multiple of R, so its low half carries into the high half exactly when
  // the low half of T is nonzero.
  fp_t  high_q   [1:Delay];
  logic nonzero_q[1:Delay];

  always_ff @(posedge clk_i) begin
    high_q[1]    <= combined_q[WideW-1:FP_W];
    nonzero_q[1] <= |combined_q[FP_W-1:0];
    for (int unsigned s = 2; s <= Delay; s++) begin
      high_q[s]    <= high_q[s-1];
      nonzero_q[s] <= nonzero_q[s-1];
    end
  end

  // STAGE 23: (T + M P) / R
  fp_t sum;
  fp_t sum_q;

  // The sum stays below 2.2 p.
  hbv_fmul_add u_sum (
      .a_i    (high_q[Delay]),
      .b_i    (mp_product[WideW-1:FP_W]),
      .carry_i(nonzero_q[Delay]),
      .sum_o  (sum)
  );

  always_ff @(posedge clk_i) begin
    sum_q <= sum;
  end

  // STAGE 24: CORRECTION AND FLAGS
  // Both subtractions and every flag compare run in parallel on the sum.
  fp_t  minus_p;
  fp_t  minus_two_p;
  logic above_p;
  logic above_two_p;
  fp_t  result;
  logic flag_value;

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_p (
      .a_i    ({1'b0, sum_q}),
      .b_i    ({1'b0, ~P}),
      .carry_i(1'b1),
      .sum_o  ({above_p, minus_p})
  );

  hbv_fmul_add #(
      .Width(FP_W + 1)
  ) u_minus_two_p (
      .a_i    ({1'b0, sum_q}),
      .b_i    ({1'b0, ~TWO_P}),
      .carry_i(1'b1),
      .sum_o  ({above_two_p, minus_two_p})
  );

  always_comb begin
    result = above_two_p ? minus_two_p : above_p ? minus_p : sum_q;
    case (control_q[StageSum].cond)
      COND_ZERO: flag_value = (sum_q == '0) || (sum_q == P) || (sum_q == TWO_P);
      COND_ODD:  flag_value = sum_q[0] ^ (above_p && !above_two_p);
      COND_HIGH: begin
        flag_value = above_two_p ? (sum_q > TWO_P_HALF_P) :
            above_p ? (sum_q > P_HALF_P) : (sum_q > HALF_P);
      end
      default:   flag_value = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    wb_o.ctx        <= control_q[StageSum].ctx;
    wb_o.wr         <= control_q[StageSum].wr;
    wb_o.dst        <= control_q[StageSum].dst;
    wb_o.data       <= result;
    wb_o.flag_wr    <= control_q[StageSum].cond != COND_NONE;
    wb_o.flag_dst   <= control_q[StageSum].flag_dst;
    wb_o.flag_value <= flag_value;
  end

  assign wb_valid_o = valid_q[Stages];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_contexts <= MAX_CONTEXTS);
  end

  // The three Fp2 slots arrive in order, with at most idle cycles between them.
  hbv_mul_op_e last_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_op_q <= MUL_AB;
    else if (valid_i) last_op_q <= req_i.op;
  end

  a_hi_after_lo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && req_i.op == MUL_FP2_HI |-> last_op_q == MUL_FP2_LO);
  a_cross_after_hi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && req_i.op == MUL_FP2_CROSS |-> last_op_q == MUL_FP2_HI);
  a_lo_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && last_op_q == MUL_FP2_LO |-> req_i.op == MUL_FP2_HI);
  a_hi_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && last_op_q == MUL_FP2_HI |-> req_i.op == MUL_FP2_CROSS);
  a_result_below_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_o |-> wb_o.data < P);
  a_sum_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[StageSum] |-> sum_q < TWO_P + P);
`endif

endmodule
