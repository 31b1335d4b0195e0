// Cover points of the DRBG: commands, known-answer failures, the reseed interval and withdrawn requests.
module hbv_cov_drbg
  import hbv_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_done_i,
    input hbv_drbg_op_e cmd_op_i,
    input logic         cmd_pass_i,
    input logic         call_done_i,
    input logic         call_stale_i,
    input logic         fail_fire_i,
    input logic         event_valid_i,
    input hbv_drbg_event_e event_i,
    input logic         req_fire_i,
    input logic         cmd_pending_i,
    input logic         pending_any_i,
    input logic         flush_valid_i,
    input logic         flush_pending_i
);

  // COMMANDS TAKING EFFECT
  instantiate_pass : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_done_i && cmd_op_i == DRBG_OP_INSTANTIATE && cmd_pass_i);
  instantiate_fail : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_done_i && cmd_op_i == DRBG_OP_INSTANTIATE && !cmd_pass_i);
  reseed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_done_i && cmd_op_i == DRBG_OP_RESEED);
  uninstantiate : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_done_i && cmd_op_i == DRBG_OP_UNINSTANTIATE);
  command_with_requests : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_done_i && pending_any_i);

  // GENERATE CALLS AND ANSWERS
  scalar_drawn : cover property (@(posedge clk_i) disable iff (!rst_ni)
      call_done_i && !call_stale_i);
  stale_call : cover property (@(posedge clk_i) disable iff (!rst_ni) call_done_i && call_stale_i);
  failure_answer : cover property (@(posedge clk_i) disable iff (!rst_ni) fail_fire_i);
  request_behind_command : cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire_i && cmd_pending_i);
  flush_of_pending : cover property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i && flush_pending_i);

  // EVENTS
  reseed_required : cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && event_i == DRBG_EVENT_RESEED_REQUIRED);
  selftest_failed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && event_i == DRBG_EVENT_SELFTEST_FAILED);

endmodule

bind hbv_drbg hbv_cov_drbg cov_drbg (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_done_i     (cmd_done),
    .cmd_op_i       (cmd_op),
    .cmd_pass_i     (cmd_pass),
    .call_done_i    (call_done),
    .call_stale_i   (call_stale),
    .fail_fire_i    (fail_fire),
    .event_valid_i  (event_valid_o),
    .event_i        (event_o),
    .req_fire_i     (req_fire),
    .cmd_pending_i  (cmd_pending_q),
    .pending_any_i  (|pending_q),
    .flush_valid_i  (flush_valid_i),
    .flush_pending_i(pending_q[flush_ctx_i])
);
