// Proof harness of hbv_sched_arbiter: free requests, enables and clears, reset in the first cycle.
module hbv_sched_arbiter_formal #(
    parameter int unsigned Requesters = 16,
    parameter int unsigned AgeLimit   = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [Requesters-1:0] request_i,
    input logic                  enable_i,
    input logic [Requesters-1:0] clear_i
);

  logic [Requesters-1:0] grant;
  logic                  started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  hbv_sched_arbiter #(
      .Requesters(Requesters),
      .AgeLimit  (AgeLimit)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request_i),
      .enable_i (enable_i),
      .clear_i  (clear_i),
      .grant_o  (grant)
  );

  hbv_sched_arbiter_props #(
      .Requesters(Requesters),
      .AgeLimit  (AgeLimit)
  ) u_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request_i),
      .enable_i (enable_i),
      .clear_i  (clear_i),
      .grant_o  (grant)
  );

endmodule
