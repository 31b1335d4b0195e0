module hbv_cov_ring #(
    parameter int unsigned IndexW = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [IndexW-1:0]     sq_tail_i,
    input logic [IndexW-1:0]     sq_head_i,
    input logic                  desc_taken_i,
    input logic [IndexW-1:0]     desc_index_i,
    input logic                  cq_full_i,
    input logic                  cpl_valid_i,
    input logic                  cpl_written_i,
    input logic [IndexW-1:0]     cq_tail_i
);

  // SUBMISSION RING
  sq_wrap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      desc_taken_i && desc_index_i == '1);
  sq_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
      IndexW'(sq_tail_i + 1'b1) == sq_head_i);

  // COMPLETION RING
  cq_wrap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_written_i && cq_tail_i == '0);
  cq_full_waiting : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cq_full_i && cpl_valid_i);

endmodule
