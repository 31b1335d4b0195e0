module hbv_cov_arbiter #(
    parameter int unsigned Requesters = 16
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [Requesters-1:0] old_i,
    input logic [Requesters-1:0] grant_i
);

  // AGING BOUND
  age_bound_reached : cover property (@(posedge clk_i) disable iff (!rst_ni) old_i != '0);
  aged_grant : cover property (@(posedge clk_i) disable iff (!rst_ni) (old_i & grant_i) != '0);

endmodule
