// Six-stage 384-bit multiplier, three Karatsuba levels on 48-bit digits.
module hbv_fmul_kara (
    input  logic                               clk_i,
    input  hbv_pkg::fp_t                       x_i,
    input  hbv_pkg::fp_t                       y_i,
    output logic         [2*hbv_pkg::FP_W-1:0] z_o
);

  // The split is polynomial: digit sums are formed without carry propagation, so every
  // operand sum lies in the first stage and every recombination works on coefficients.
  localparam int unsigned DigitW = 48;
  localparam int unsigned Digits = 8;
  localparam int unsigned Halves = 4;
  localparam int unsigned LeafW = 51;  // sum of up to eight digits
  localparam int unsigned Leaves = 27;
  localparam int unsigned PieceW = 17;
  localparam int unsigned Pieces = 3;
  localparam int unsigned SumW = PieceW + 3;  // sum of up to eight digit pieces
  localparam int unsigned PartialW = 2 * SumW;
  localparam int unsigned ProductW = 2 * LeafW;
  localparam int unsigned CoefW = 104;
  localparam int unsigned Coefs = 2 * Digits - 1;
  localparam int unsigned FullW = Digits * DigitW;
  localparam int unsigned OutW = 2 * FullW;
  localparam int unsigned Ways = 3;  // low half, high half, sum

  typedef logic [Pieces-1:0][SumW-1:0] pieces_t;
  typedef pieces_t [Leaves-1:0] leaves_t;
  typedef logic [CoefW-1:0] coef_t;

  // Leaf l = 9 d1 + 3 d2 + d3 with each d selecting the low half (0), the high half (1) or
  // their sum (2) at one level. Each 17-bit piece of a leaf is summed apart, with no carry
  // into the next piece, and the pieces at their places add up to the leaf. No sum here is then
  // longer than 20 bits, because synthesis built the 51-bit sums as ripple chains that the
  // layout estimate of the whole chip found late.
  function automatic leaves_t split_leaves(logic [FullW-1:0] value);
    logic [LeafW-1:0] wide;
    pieces_t [Digits-1:0] digit;
    pieces_t [Halves-1:0] level1;
    pieces_t [1:0] level2;
    leaves_t leaf;
    for (int unsigned i = 0; i < Digits; i++) begin
      wide = LeafW'(value[i*DigitW+:DigitW]);
      for (int unsigned j = 0; j < Pieces; j++) digit[i][j] = SumW'(wide[j*PieceW+:PieceW]);
    end
    for (int unsigned d1 = 0; d1 < Ways; d1++) begin
      for (int unsigned i = 0; i < Halves; i++) begin
        for (int unsigned j = 0; j < Pieces; j++) begin
          case (d1)
            0: level1[i][j] = digit[i][j];
            1: level1[i][j] = digit[i+Halves][j];
            default: level1[i][j] = digit[i][j] + digit[i+Halves][j];
          endcase
        end
      end
      for (int unsigned d2 = 0; d2 < Ways; d2++) begin
        for (int unsigned i = 0; i < 2; i++) begin
          for (int unsigned j = 0; j < Pieces; j++) begin
            case (d2)
              0: level2[i][j] = level1[i][j];
              1: level2[i][j] = level1[i+2][j];
              default: level2[i][j] = level1[i][j] + level1[i+2][j];
            endcase
          end
        end
        for (int unsigned j = 0; j < Pieces; j++) begin
          leaf[9*d1+3*d2+0][j] = level2[0][j];
          leaf[9*d1+3*d2+1][j] = level2[1][j];
          leaf[9*d1+3*d2+2][j] = level2[0][j] + level2[1][j];
        end
      end
    end
    return leaf;
  endfunction

  // STAGE 1: LEAF OPERANDS
  leaves_t x_leaf_q;
  leaves_t y_leaf_q;

  always_ff @(posedge clk_i) begin
    x_leaf_q <= split_leaves(x_i);
    y_leaf_q <= split_leaves(y_i);
  end

  // STAGE 2: PARTIAL PRODUCTS
  logic [PartialW-1:0] partial_q[Leaves][Pieces][Pieces];

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Leaves; l++) begin
      for (int unsigned j = 0; j < Pieces; j++) begin
        for (int unsigned k = 0; k < Pieces; k++) begin
          partial_q[l][j][k] <= PartialW'(x_leaf_q[l][j]) * PartialW'(y_leaf_q[l][k]);
        end
      end
    end
  end

  // STAGE 3: LEAF PRODUCTS
  // Each leaf product stays below 2^102, so no term of its sum loses bits.
  logic [ProductW-1:0] product_q[Leaves];

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Leaves; l++) begin
      logic [ProductW-1:0] sum;
      sum = '0;
      for (int unsigned j = 0; j < Pieces; j++) begin
        for (int unsigned k = 0; k < Pieces; k++) begin
          sum = sum + (ProductW'(partial_q[l][j][k]) << (PieceW * (j + k)));
        end
      end
      product_q[l] <= sum;
    end
  end

  // STAGE 4: LEVELS 3 AND 2
  // Each coefficient here is a signed sum of at most nine leaf products, which synthesis
  // builds as one carry-save tree and a single 104-bit carry chain.
  coef_t level2_q[3][7];

  always_ff @(posedge clk_i) begin
    for (int unsigned d1 = 0; d1 < Ways; d1++) begin
      coef_t level3[3][3];
      coef_t middle;
      coef_t sum[7];
      for (int unsigned d2 = 0; d2 < Ways; d2++) begin
        level3[d2][0] = CoefW'(product_q[9*d1+3*d2+0]);
        level3[d2][2] = CoefW'(product_q[9*d1+3*d2+1]);
        level3[d2][1] = CoefW'(product_q[9*d1+3*d2+2]) - level3[d2][0] - level3[d2][2];
      end
      for (int unsigned k = 0; k < 7; k++) sum[k] = '0;
      for (int unsigned k = 0; k < 3; k++) begin
        middle   = level3[2][k] - level3[0][k] - level3[1][k];
        sum[k]   = sum[k] + level3[0][k];
        sum[k+2] = sum[k+2] + middle;
        sum[k+4] = sum[k+4] + level3[1][k];
      end
      for (int unsigned k = 0; k < 7; k++) level2_q[d1][k] <= sum[k];
    end
  end

  // STAGE 5: LEVEL 1
  coef_t coef_q[Coefs];

  always_ff @(posedge clk_i) begin
    coef_t middle;
    coef_t sum[Coefs];
    for (int unsigned k = 0; k < Coefs; k++) sum[k] = '0;
    for (int unsigned k = 0; k < 7; k++) begin
      middle   = level2_q[2][k] - level2_q[0][k] - level2_q[1][k];
      sum[k]   = sum[k] + level2_q[0][k];
      sum[k+4] = sum[k+4] + middle;
      sum[k+8] = sum[k+8] + level2_q[1][k];
    end
    for (int unsigned k = 0; k < Coefs; k++) coef_q[k] <= sum[k];
  end

  // STAGE 6: CARRY PROPAGATION
  // Each coefficient is below 2^99, so it spans at most three digit columns. The three
  // column vectors are compressed to two and added once.
  logic [OutW-1:0] column_low;
  logic [OutW-1:0] column_mid;
  logic [OutW-1:0] column_top;
  logic [OutW-1:0] save_sum;
  logic [OutW-1:0] save_carry;
  logic [OutW-1:0] total;

  always_comb begin
    column_low = '0;
    column_mid = '0;
    column_top = '0;
    for (int unsigned k = 0; k < Coefs; k++) begin
      column_low[k*DigitW+:DigitW] = coef_q[k][DigitW-1:0];
      if (k + 1 < 2 * Digits) column_mid[(k+1)*DigitW+:DigitW] = coef_q[k][2*DigitW-1:DigitW];
      if (k + 2 < 2 * Digits) begin
        column_top[(k+2)*DigitW+:DigitW] = DigitW'(coef_q[k][CoefW-1:2*DigitW]);
      end
    end
    save_sum = column_low ^ column_mid ^ column_top;
    save_carry = ((column_low & column_mid) | (column_low & column_top) |
        (column_mid & column_top)) << 1;
  end

  hbv_fmul_add #(
      .Width(OutW)
  ) u_final_add (
      .a_i    (save_sum),
      .b_i    (save_carry),
      .carry_i(1'b0),
      .sum_o  (total)
  );

  always_ff @(posedge clk_i) begin
    z_o <= total;
  end

endmodule
