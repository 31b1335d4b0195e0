module hbv_cov_sched (
    input logic clk_i,
    input logic rst_ni,
    input logic mul_conflict_i,
    input logic lin_conflict_i,
    input logic bank_claim_i
);

  // BANK CONFLICTS RESOLVED
  // A conflicting issue reads its second source a cycle late, and a claim holds back products.
  mul_conflict_issued : cover property (@(posedge clk_i) disable iff (!rst_ni) mul_conflict_i);
  lin_conflict_issued : cover property (@(posedge clk_i) disable iff (!rst_ni) lin_conflict_i);
  bank_claimed : cover property (@(posedge clk_i) disable iff (!rst_ni) bank_claim_i);

endmodule
