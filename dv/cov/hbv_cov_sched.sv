module hbv_cov_sched (
    input logic clk_i,
    input logic rst_ni,
    input logic mul_conflict_i,
    input logic lin_conflict_i,
    input logic bank_claim_i,
    input logic pair_load_flushed_i,
    input logic pair_store_flushed_i
);

  // BANK CONFLICTS RESOLVED
  // A conflicting issue reads its second source a cycle late, and a claim holds back products.
  mul_conflict_issued : cover property (@(posedge clk_i) disable iff (!rst_ni) mul_conflict_i);
  lin_conflict_issued : cover property (@(posedge clk_i) disable iff (!rst_ni) lin_conflict_i);
  bank_claimed : cover property (@(posedge clk_i) disable iff (!rst_ni) bank_claim_i);

  // FLUSH DURING A PAIR-STORE OPERATION
  // The flush lands while the linear lane still has slots of the context's LOAD or STORE to send.
  pair_load_flushed : cover property (@(posedge clk_i) disable iff (!rst_ni) pair_load_flushed_i);
  pair_store_flushed : cover property (@(posedge clk_i) disable iff (!rst_ni) pair_store_flushed_i);

endmodule
