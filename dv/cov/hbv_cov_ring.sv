module hbv_cov_ring #(
    parameter int unsigned IndexW = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [IndexW-1:0]     sq_tail_i,
    input logic [IndexW-1:0]     sq_head_i,
    input logic                  desc_taken_i,
    input logic [IndexW-1:0]     desc_index_i,
    input logic                  fetch_held_i,       // fetch waits for admission's stage
    input logic                  last_beat_i,
    input logic                  beat_err_i,         // error on this or an earlier beat
    input logic                  head_sent_i,
    input logic                  head_rejected_i,
    input logic                  sq_restart_i,
    input logic                  cq_restart_i,
    input logic                  cpl_error_i,        // error response of a completion write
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

  fetch_behind_stage : cover property (@(posedge clk_i) disable iff (!rst_ni) fetch_held_i);

  // END OF AN ENTRY AFTER ITS HEAD
  rejected_entry_ends : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_beat_i && head_sent_i && head_rejected_i && !beat_err_i);
  rejected_entry_fails : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_beat_i && head_sent_i && head_rejected_i && beat_err_i);
  passed_head_fails : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_beat_i && head_sent_i && !head_rejected_i && beat_err_i);
  first_beat_fails : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_beat_i && !head_sent_i && beat_err_i);

  // RESTART WITH AN ERROR RESPONSE
  sq_restart_at_error : cover property (@(posedge clk_i) disable iff (!rst_ni)
      sq_restart_i && last_beat_i && beat_err_i);
  cq_restart_at_error : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cq_restart_i && cpl_error_i);

  // COMPLETION RING
  cq_wrap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_written_i && cq_tail_i == '0);
  cq_full_waiting : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cq_full_i && cpl_valid_i);

endmodule
