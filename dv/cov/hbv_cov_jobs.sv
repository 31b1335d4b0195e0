module hbv_cov_jobs
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic        [MAX_CONTEXTS-1:0]           end_now_i,
    input hbv_status_e [MAX_CONTEXTS-1:0]           end_status_i,
    input hbv_job_e    [MAX_CONTEXTS-1:0]           job_i,
    input logic        [MAX_CONTEXTS-1:0][JOB_ROW_W-1:0] row_i,
    input logic        [MAX_CONTEXTS-1:0]           advance_i,
    input logic                                     reject_i,
    input logic                                     stage_known_i,
    input hbv_job_e                                 stage_job_i,
    input logic                                     stage_abort_i,
    input hbv_status_e                              check_status_i,
    input logic                                     const_locked_i,
    input logic        [CONST_PARTS-1:0]            const_complete_i,
    input logic                                     jobs_busy_i,
    input logic                                     head_reject_i,      // before the entry's end
    input logic                                     head_closed_end_i   // entry ends after that
);

  localparam int unsigned NumJobs = 7;
  localparam int unsigned NumStatus = 13;
  localparam int unsigned NumRows = 2 ** JOB_ROW_W;

  // COMPLETIONS BY COMMAND AND STATUS
  // A rejected descriptor completes from the admission stage, a job from its context.
  logic [NumJobs-1:0][NumStatus-1:0] ended;
  logic [NumJobs-1:0][NumRows-1:0] aborted;

  always_comb begin
    ended   = '0;
    aborted = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (end_now_i[c]) begin
        ended[job_i[c]][end_status_i[c]] = 1'b1;
        if (end_status_i[c] == ST_ABORTED) aborted[job_i[c]][row_i[c]] = 1'b1;
      end
    end
    if (reject_i && stage_known_i) begin
      ended[stage_job_i][stage_abort_i ? ST_ABORTED : check_status_i] = 1'b1;
    end
  end

`define HBV_COV_STATUS(NAME, JOB, STATUS) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) ended[JOB][STATUS]);

  `HBV_COV_STATUS(hash_g2_ok, JOB_HASH_G2, ST_OK)
  `HBV_COV_STATUS(hash_g2_invalid, JOB_HASH_G2, ST_INVALID)
  `HBV_COV_STATUS(hash_g2_bad_flags, JOB_HASH_G2, ST_BAD_FLAGS)
  `HBV_COV_STATUS(hash_g2_x_out_of_range, JOB_HASH_G2, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(hash_g2_not_on_curve, JOB_HASH_G2, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(hash_g2_not_in_subgroup, JOB_HASH_G2, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(hash_g2_infinity, JOB_HASH_G2, ST_INFINITY)
  `HBV_COV_STATUS(hash_g2_bad_length, JOB_HASH_G2, ST_BAD_LENGTH)
  `HBV_COV_STATUS(hash_g2_bad_dst, JOB_HASH_G2, ST_BAD_DST)
  `HBV_COV_STATUS(hash_g2_bus_error, JOB_HASH_G2, ST_BUS_ERROR)
  `HBV_COV_STATUS(hash_g2_aborted, JOB_HASH_G2, ST_ABORTED)
  `HBV_COV_STATUS(hash_g2_no_constants, JOB_HASH_G2, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(verify_fast_ok, JOB_VERIFY_FAST, ST_OK)
  `HBV_COV_STATUS(verify_fast_invalid, JOB_VERIFY_FAST, ST_INVALID)
  `HBV_COV_STATUS(verify_fast_bad_flags, JOB_VERIFY_FAST, ST_BAD_FLAGS)
  `HBV_COV_STATUS(verify_fast_x_out_of_range, JOB_VERIFY_FAST, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(verify_fast_not_on_curve, JOB_VERIFY_FAST, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(verify_fast_not_in_subgroup, JOB_VERIFY_FAST, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(verify_fast_infinity, JOB_VERIFY_FAST, ST_INFINITY)
  `HBV_COV_STATUS(verify_fast_bad_length, JOB_VERIFY_FAST, ST_BAD_LENGTH)
  `HBV_COV_STATUS(verify_fast_bad_dst, JOB_VERIFY_FAST, ST_BAD_DST)
  `HBV_COV_STATUS(verify_fast_bus_error, JOB_VERIFY_FAST, ST_BUS_ERROR)
  `HBV_COV_STATUS(verify_fast_aborted, JOB_VERIFY_FAST, ST_ABORTED)
  `HBV_COV_STATUS(verify_fast_no_constants, JOB_VERIFY_FAST, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(verify_agg_ok, JOB_VERIFY_AGG, ST_OK)
  `HBV_COV_STATUS(verify_agg_invalid, JOB_VERIFY_AGG, ST_INVALID)
  `HBV_COV_STATUS(verify_agg_bad_flags, JOB_VERIFY_AGG, ST_BAD_FLAGS)
  `HBV_COV_STATUS(verify_agg_x_out_of_range, JOB_VERIFY_AGG, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(verify_agg_not_on_curve, JOB_VERIFY_AGG, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(verify_agg_not_in_subgroup, JOB_VERIFY_AGG, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(verify_agg_infinity, JOB_VERIFY_AGG, ST_INFINITY)
  `HBV_COV_STATUS(verify_agg_bad_length, JOB_VERIFY_AGG, ST_BAD_LENGTH)
  `HBV_COV_STATUS(verify_agg_bad_dst, JOB_VERIFY_AGG, ST_BAD_DST)
  `HBV_COV_STATUS(verify_agg_bus_error, JOB_VERIFY_AGG, ST_BUS_ERROR)
  `HBV_COV_STATUS(verify_agg_aborted, JOB_VERIFY_AGG, ST_ABORTED)
  `HBV_COV_STATUS(verify_agg_no_constants, JOB_VERIFY_AGG, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(check_g1_ok, JOB_CHECK_G1, ST_OK)
  `HBV_COV_STATUS(check_g1_invalid, JOB_CHECK_G1, ST_INVALID)
  `HBV_COV_STATUS(check_g1_bad_flags, JOB_CHECK_G1, ST_BAD_FLAGS)
  `HBV_COV_STATUS(check_g1_x_out_of_range, JOB_CHECK_G1, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(check_g1_not_on_curve, JOB_CHECK_G1, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(check_g1_not_in_subgroup, JOB_CHECK_G1, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(check_g1_infinity, JOB_CHECK_G1, ST_INFINITY)
  `HBV_COV_STATUS(check_g1_bad_length, JOB_CHECK_G1, ST_BAD_LENGTH)
  `HBV_COV_STATUS(check_g1_bad_dst, JOB_CHECK_G1, ST_BAD_DST)
  `HBV_COV_STATUS(check_g1_bus_error, JOB_CHECK_G1, ST_BUS_ERROR)
  `HBV_COV_STATUS(check_g1_aborted, JOB_CHECK_G1, ST_ABORTED)
  `HBV_COV_STATUS(check_g1_no_constants, JOB_CHECK_G1, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(check_g2_ok, JOB_CHECK_G2, ST_OK)
  `HBV_COV_STATUS(check_g2_invalid, JOB_CHECK_G2, ST_INVALID)
  `HBV_COV_STATUS(check_g2_bad_flags, JOB_CHECK_G2, ST_BAD_FLAGS)
  `HBV_COV_STATUS(check_g2_x_out_of_range, JOB_CHECK_G2, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(check_g2_not_on_curve, JOB_CHECK_G2, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(check_g2_not_in_subgroup, JOB_CHECK_G2, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(check_g2_infinity, JOB_CHECK_G2, ST_INFINITY)
  `HBV_COV_STATUS(check_g2_bad_length, JOB_CHECK_G2, ST_BAD_LENGTH)
  `HBV_COV_STATUS(check_g2_bad_dst, JOB_CHECK_G2, ST_BAD_DST)
  `HBV_COV_STATUS(check_g2_bus_error, JOB_CHECK_G2, ST_BUS_ERROR)
  `HBV_COV_STATUS(check_g2_aborted, JOB_CHECK_G2, ST_ABORTED)
  `HBV_COV_STATUS(check_g2_no_constants, JOB_CHECK_G2, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(hash_g1_ok, JOB_HASH_G1, ST_OK)
  `HBV_COV_STATUS(hash_g1_invalid, JOB_HASH_G1, ST_INVALID)
  `HBV_COV_STATUS(hash_g1_bad_flags, JOB_HASH_G1, ST_BAD_FLAGS)
  `HBV_COV_STATUS(hash_g1_x_out_of_range, JOB_HASH_G1, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(hash_g1_not_on_curve, JOB_HASH_G1, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(hash_g1_not_in_subgroup, JOB_HASH_G1, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(hash_g1_infinity, JOB_HASH_G1, ST_INFINITY)
  `HBV_COV_STATUS(hash_g1_bad_length, JOB_HASH_G1, ST_BAD_LENGTH)
  `HBV_COV_STATUS(hash_g1_bad_dst, JOB_HASH_G1, ST_BAD_DST)
  `HBV_COV_STATUS(hash_g1_bus_error, JOB_HASH_G1, ST_BUS_ERROR)
  `HBV_COV_STATUS(hash_g1_aborted, JOB_HASH_G1, ST_ABORTED)
  `HBV_COV_STATUS(hash_g1_no_constants, JOB_HASH_G1, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(verify_batch_ok, JOB_VERIFY_BATCH, ST_OK)
  `HBV_COV_STATUS(verify_batch_invalid, JOB_VERIFY_BATCH, ST_INVALID)
  `HBV_COV_STATUS(verify_batch_bad_flags, JOB_VERIFY_BATCH, ST_BAD_FLAGS)
  `HBV_COV_STATUS(verify_batch_x_out_of_range, JOB_VERIFY_BATCH, ST_X_OUT_OF_RANGE)
  `HBV_COV_STATUS(verify_batch_not_on_curve, JOB_VERIFY_BATCH, ST_NOT_ON_CURVE)
  `HBV_COV_STATUS(verify_batch_not_in_subgroup, JOB_VERIFY_BATCH, ST_NOT_IN_SUBGROUP)
  `HBV_COV_STATUS(verify_batch_infinity, JOB_VERIFY_BATCH, ST_INFINITY)
  `HBV_COV_STATUS(verify_batch_bad_length, JOB_VERIFY_BATCH, ST_BAD_LENGTH)
  `HBV_COV_STATUS(verify_batch_bad_dst, JOB_VERIFY_BATCH, ST_BAD_DST)
  `HBV_COV_STATUS(verify_batch_bus_error, JOB_VERIFY_BATCH, ST_BUS_ERROR)
  `HBV_COV_STATUS(verify_batch_aborted, JOB_VERIFY_BATCH, ST_ABORTED)
  `HBV_COV_STATUS(verify_batch_no_constants, JOB_VERIFY_BATCH, ST_NO_CONSTANTS)
  `HBV_COV_STATUS(verify_batch_no_seed, JOB_VERIFY_BATCH, ST_NO_SEED)
  invalid_opcode : cover property (@(posedge clk_i) disable iff (!rst_ni)
      reject_i && !stage_known_i);
  // the opcode of a build without G1
  hash_g1_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
      reject_i && !stage_known_i && stage_job_i == JOB_HASH_G1);

  // the opcode of the builds without pairing or without G1
  verify_batch_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
      reject_i && !stage_known_i && stage_job_i == JOB_VERIFY_BATCH);
`undef HBV_COV_STATUS

  // NO_CONSTANTS FROM AN INCOMPLETE PART
  // The table is locked, so the part the job reads decides.
  logic no_constants_locked;

  assign no_constants_locked = reject_i && !stage_abort_i && check_status_i == ST_NO_CONSTANTS &&
      const_locked_i;

  no_constants_g2_part : cover property (@(posedge clk_i) disable iff (!rst_ni)
      no_constants_locked && stage_job_i != JOB_HASH_G1 && !const_complete_i[CONST_PART_G2]);
  no_constants_g1_part : cover property (@(posedge clk_i) disable iff (!rst_ni)
      no_constants_locked && stage_job_i == JOB_HASH_G1 && !const_complete_i[CONST_PART_G1]);

  // HASH_G1 PHASES
  // Each row completes, and the result write ends with an error response.
  logic [2:0] hash_g1_done;
  logic       hash_g1_result_error;

  always_comb begin
    hash_g1_done = '0;
    hash_g1_result_error = 1'b0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (job_i[c] == JOB_HASH_G1) begin
        if (advance_i[c] && row_i[c] == 4'd0) hash_g1_done[0] = 1'b1;
        if (advance_i[c] && row_i[c] == 4'd1) hash_g1_done[1] = 1'b1;
        if (end_now_i[c] && row_i[c] == 4'd2) begin
          if (end_status_i[c] == ST_OK) hash_g1_done[2] = 1'b1;
          if (end_status_i[c] == ST_BUS_ERROR) hash_g1_result_error = 1'b1;
        end
      end
    end
  end

  hash_g1_map_done : cover property (@(posedge clk_i) disable iff (!rst_ni) hash_g1_done[0]);
  hash_g1_out_done : cover property (@(posedge clk_i) disable iff (!rst_ni) hash_g1_done[1]);
  hash_g1_written : cover property (@(posedge clk_i) disable iff (!rst_ni) hash_g1_done[2]);
  hash_g1_result_bus_error : cover property (@(posedge clk_i) disable iff (!rst_ni)
      hash_g1_result_error);

  // ABORT IN EVERY JOB PHASE
  // A phase is a row of the job's phase table, and the admission stage before it.
`define HBV_COV_ABORT(NAME, JOB, ROW) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) aborted[JOB][ROW]);

  abort_staged : cover property (@(posedge clk_i) disable iff (!rst_ni) reject_i && stage_abort_i);
  `HBV_COV_ABORT(abort_hash_g2_row0, JOB_HASH_G2, 0)
  `HBV_COV_ABORT(abort_hash_g2_row1, JOB_HASH_G2, 1)
  `HBV_COV_ABORT(abort_hash_g1_row0, JOB_HASH_G1, 0)
  `HBV_COV_ABORT(abort_hash_g1_row1, JOB_HASH_G1, 1)
  `HBV_COV_ABORT(abort_verify_fast_row0, JOB_VERIFY_FAST, 0)
  `HBV_COV_ABORT(abort_verify_fast_row1, JOB_VERIFY_FAST, 1)
  `HBV_COV_ABORT(abort_verify_fast_row2, JOB_VERIFY_FAST, 2)
  `HBV_COV_ABORT(abort_verify_fast_row3, JOB_VERIFY_FAST, 3)
  `HBV_COV_ABORT(abort_verify_fast_row4, JOB_VERIFY_FAST, 4)
  `HBV_COV_ABORT(abort_verify_fast_row5, JOB_VERIFY_FAST, 5)
  `HBV_COV_ABORT(abort_verify_fast_row6, JOB_VERIFY_FAST, 6)
  `HBV_COV_ABORT(abort_verify_fast_row7, JOB_VERIFY_FAST, 7)
  `HBV_COV_ABORT(abort_verify_fast_row8, JOB_VERIFY_FAST, 8)
  `HBV_COV_ABORT(abort_verify_fast_row9, JOB_VERIFY_FAST, 9)
  `HBV_COV_ABORT(abort_verify_agg_row0, JOB_VERIFY_AGG, 0)
  `HBV_COV_ABORT(abort_verify_agg_row1, JOB_VERIFY_AGG, 1)
  `HBV_COV_ABORT(abort_verify_agg_row2, JOB_VERIFY_AGG, 2)
  `HBV_COV_ABORT(abort_verify_agg_row3, JOB_VERIFY_AGG, 3)
  `HBV_COV_ABORT(abort_verify_agg_row4, JOB_VERIFY_AGG, 4)
  `HBV_COV_ABORT(abort_verify_agg_row5, JOB_VERIFY_AGG, 5)
  `HBV_COV_ABORT(abort_verify_agg_row6, JOB_VERIFY_AGG, 6)
  `HBV_COV_ABORT(abort_verify_agg_row7, JOB_VERIFY_AGG, 7)
  `HBV_COV_ABORT(abort_verify_agg_row8, JOB_VERIFY_AGG, 8)
  `HBV_COV_ABORT(abort_verify_agg_row9, JOB_VERIFY_AGG, 9)
  `HBV_COV_ABORT(abort_verify_agg_row10, JOB_VERIFY_AGG, 10)
  `HBV_COV_ABORT(abort_check_g1_row0, JOB_CHECK_G1, 0)
  `HBV_COV_ABORT(abort_check_g1_row1, JOB_CHECK_G1, 1)
  `HBV_COV_ABORT(abort_check_g1_row2, JOB_CHECK_G1, 2)
  `HBV_COV_ABORT(abort_check_g2_row0, JOB_CHECK_G2, 0)
  `HBV_COV_ABORT(abort_check_g2_row1, JOB_CHECK_G2, 1)
  `HBV_COV_ABORT(abort_check_g2_row2, JOB_CHECK_G2, 2)
  `HBV_COV_ABORT(abort_verify_batch_row0, JOB_VERIFY_BATCH, 0)
  `HBV_COV_ABORT(abort_verify_batch_row1, JOB_VERIFY_BATCH, 1)
  `HBV_COV_ABORT(abort_verify_batch_row2, JOB_VERIFY_BATCH, 2)
  `HBV_COV_ABORT(abort_verify_batch_row3, JOB_VERIFY_BATCH, 3)
  `HBV_COV_ABORT(abort_verify_batch_row4, JOB_VERIFY_BATCH, 4)
  `HBV_COV_ABORT(abort_verify_batch_row5, JOB_VERIFY_BATCH, 5)
  `HBV_COV_ABORT(abort_verify_batch_row6, JOB_VERIFY_BATCH, 6)
  `HBV_COV_ABORT(abort_verify_batch_row7, JOB_VERIFY_BATCH, 7)
  `HBV_COV_ABORT(abort_verify_batch_row8, JOB_VERIFY_BATCH, 8)
  `HBV_COV_ABORT(abort_verify_batch_row9, JOB_VERIFY_BATCH, 9)
  `HBV_COV_ABORT(abort_verify_batch_row10, JOB_VERIFY_BATCH, 10)
  `HBV_COV_ABORT(abort_verify_batch_row11, JOB_VERIFY_BATCH, 11)

`undef HBV_COV_ABORT

  // FIRST BEAT OF THE ENTRY
  // A head rejected before its entry ends, and its entry ending after the completion is queued.
  // A passed head dropped for a read error is a point of the ring (passed_head_fails).
  head_rejected : cover property (@(posedge clk_i) disable iff (!rst_ni) head_reject_i);
  head_completion_before_end : cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_closed_end_i);

  // RESET IN MID-TRAFFIC
  // The flag starts clear so that the random initial state never counts as traffic.
  logic traffic_q = 1'b0;

  always_ff @(posedge clk_i) traffic_q <= rst_ni && jobs_busy_i;

  reset_with_jobs : cover property (@(posedge clk_i) !rst_ni && traffic_q);

endmodule

bind hbv_jobs hbv_cov_jobs cov_jobs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .end_now_i        (end_now),
    .end_status_i     (end_status),
    .job_i            (job_q),
    .row_i            (row_q),
    .advance_i        (advance),
    .reject_i         (reject),
    .stage_known_i    (stage_q.known),
    .stage_job_i      (stage_q.job),
    .stage_abort_i    (stage_abort),
    .check_status_i   (u_admit.check_status),
    .const_locked_i   (const_locked_i),
    .const_complete_i (const_complete_i),
    .jobs_busy_i      (jobs_busy_o),
    .head_reject_i    (reject && !u_admit.stage_whole_q),
    .head_closed_end_i(u_admit.stage_closed_q && desc_drop_i)
);
