// Aging check of the scheduler's lane arbiter hbv_sched_arbiter at its ports.
module hbv_sched_arbiter_props #(
    parameter int unsigned Requesters = 16,
    parameter int unsigned AgeLimit   = 8,
    // A requester that asks without a break is passed over in at most AgeLimit granting cycles
    // before it turns old, and then once by each other requester.
    parameter int unsigned MissBound  = AgeLimit + Requesters - 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [Requesters-1:0] request_i,
    input logic                  enable_i,
    input logic [Requesters-1:0] clear_i,
    input logic [Requesters-1:0] grant_o
);

  localparam int unsigned MissW = $clog2(MissBound + 2);

  // PASSED-OVER CYCLES
  // Cycles in which the arbiter grants another requester while this one asks, counted from the
  // start of its request and cleared by its grant, its clear or a break in its request.
  logic [Requesters-1:0][MissW-1:0] missed_q;
  logic                             in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Requesters; i++) begin
        if (!request_i[i] || grant_o[i] || clear_i[i]) missed_q[i] <= '0;
        else if (enable_i && missed_q[i] != '1) missed_q[i] <= missed_q[i] + 1'b1;
      end
    end
  end

  always_comb begin
    in_bound = 1'b1;
    for (int unsigned i = 0; i < Requesters; i++) begin
      if (32'(missed_q[i]) > MissBound) in_bound = 1'b0;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  f_age_bound : assert property (@(posedge clk_i) !rst_ni || in_bound);
`else
  a_age_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) in_bound);
`endif

endmodule
