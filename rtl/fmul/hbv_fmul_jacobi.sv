// Binary Jacobi-symbol engine for (a / p), one reduction step per cycle.
module hbv_fmul_jacobi (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  hbv_pkg::fp_t value_i,
    input  logic         kill_i,
    input  logic         ack_i,
    output logic         busy_o,
    output logic         done_o,
    output logic         residue_o
);

  import hbv_pkg::*;

  localparam int unsigned Width = FP_BITS;
  localparam logic [Width-1:0] ONE = 1;

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DONE
  } state_e;

  state_e             state_q;
  logic   [Width-1:0] a_q;
  logic   [Width-1:0] n_q;
  logic               negative_q;  // sign of the symbol so far
  logic               residue_q;

  // ODD STEP
  // Both differences are formed at once so the swap needs no second carry chain.
  logic   [Width-1:0] a_minus_n;
  logic   [Width-1:0] n_minus_a;
  logic               a_at_least_n;
  logic               n_flip;  // (2 / n) = -1
  logic               a_flip;  // (2 / a) = -1
  logic               both_three;  // reciprocity sign

  hbv_fmul_add #(
      .Width(Width + 1)
  ) u_a_minus_n (
      .a_i    ({1'b0, a_q}),
      .b_i    ({1'b0, ~n_q}),
      .carry_i(1'b1),
      .sum_o  ({a_at_least_n, a_minus_n})
  );

  hbv_fmul_add #(
      .Width(Width)
  ) u_n_minus_a (
      .a_i    (n_q),
      .b_i    (~a_q),
      .carry_i(1'b1),
      .sum_o  (n_minus_a)
  );

  assign n_flip = n_q[2:0] == 3'd3 || n_q[2:0] == 3'd5;
  assign a_flip = a_q[2:0] == 3'd3 || a_q[2:0] == 3'd5;
  assign both_three = a_q[1:0] == 2'd3 && n_q[1:0] == 2'd3;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
    end else if (kill_i) begin
      state_q <= IDLE;
    end else begin
      case (state_q)
        IDLE: if (start_i) state_q <= RUN;
        RUN: if (a_q == '0) state_q <= DONE;
        DONE: if (ack_i) state_q <= IDLE;
        default: state_q <= IDLE;
      endcase
    end
  end

  // DATAPATH
  // An odd a becomes |a - n| / 2 and n the smaller of the two. The sign follows (2 / n) for
  // every halving and reciprocity for every swap, and two halvings at once leave it alone.
  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && start_i) begin
      a_q        <= value_i[Width-1:0];
      n_q        <= P[Width-1:0];
      negative_q <= 1'b0;
    end else if (state_q == RUN) begin
      if (a_q == '0) begin
        residue_q <= !negative_q || n_q != ONE;
      end else if (a_q[1:0] == 2'b00) begin
        a_q <= a_q >> 2;
      end else if (!a_q[0]) begin
        a_q        <= a_q >> 1;
        negative_q <= negative_q ^ n_flip;
      end else if (a_at_least_n) begin
        a_q        <= a_minus_n >> 1;
        negative_q <= negative_q ^ n_flip;
      end else begin
        a_q        <= n_minus_a >> 1;
        n_q        <= a_q;
        negative_q <= negative_q ^ both_three ^ a_flip;
      end
    end
  end

  assign busy_o    = state_q != IDLE;
  assign done_o    = state_q == DONE;
  assign residue_o = residue_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_value_below_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && state_q == IDLE |-> value_i < P);
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == IDLE);
  a_n_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == RUN |-> n_q[0]);
`endif

endmodule
