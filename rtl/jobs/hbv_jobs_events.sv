// Job events: row progress, failures, the end of each job and the match of an abort.
module hbv_jobs_events
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
#(
    parameter type barrier_t = hbv_barrier_t,
    parameter type fail_t = hbv_fail_t,
    parameter type done_t = hbv_done_t,
    parameter type out_done_t = hbv_out_done_t,
    parameter type scalar_req_t = hbv_scalar_req_t,
    parameter type scalar_rsp_t = hbv_scalar_rsp_t
) (
    // Reports of the units
    input logic                    barrier_valid_i,
    input barrier_t                barrier_i,
    input logic                    xmd_done_valid_i,
    input done_t                   xmd_done_i,
    input logic                    parse_done_valid_i,
    input done_t                   parse_done_i,
    input logic                    out_done_valid_i,
    input out_done_t               out_done_i,
    input logic                    page_grant_valid_i,
    input done_t                   page_grant_i,
    input logic                    dma_fail_valid_i,
    input fail_t                   dma_fail_i,
    input logic                    parse_fail_valid_i,
    input fail_t                   parse_fail_i,
    input logic                    leg_fail_valid_i,
    input fail_t                   leg_fail_i,
    input logic                    scalar_taken_i,
    input scalar_req_t             scalar_taken_req_i,
    input logic                    scalar_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the scalar itself goes to the sequencers
    input scalar_rsp_t             scalar_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    abort_valid_i,
    input logic        [TAG_W-1:0] abort_tag_i,

    // Context state
    input logic       [MAX_CONTEXTS-1:0]               running_i,
    input logic       [MAX_CONTEXTS-1:0]               fresh_i,
    input logic       [MAX_CONTEXTS-1:0]               no_return_i,
    input logic       [MAX_CONTEXTS-1:0][NUM_CMDS-1:0] pending_i,
    input logic       [MAX_CONTEXTS-1:0][NUM_CMDS-1:0] wait_i,
    input logic       [MAX_CONTEXTS-1:0][   GEN_W-1:0] gen_i,
    input logic       [MAX_CONTEXTS-1:0][   TAG_W-1:0] tag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the row is passed whole, only its end bits are read
    input hbv_phase_t [MAX_CONTEXTS-1:0]               phase_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Outcome of this cycle
    output logic        [MAX_CONTEXTS-1:0]               end_now_o,
    output hbv_status_e [MAX_CONTEXTS-1:0]               end_status_o,
    output logic        [MAX_CONTEXTS-1:0]               advance_o,
    output logic        [MAX_CONTEXTS-1:0]               abort_match_o,
    output logic        [MAX_CONTEXTS-1:0][NUM_CMDS-1:0] wait_left_o
);

  // Within one cycle a failure wins over the end of the job, and both win over an abort.
  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      logic barrier_hit;
      logic xmd_hit;
      logic parse_hit;
      logic out_hit;
      logic page_hit;
      logic row_done;
      logic dma_fail_hit;
      logic parse_fail_hit;
      logic leg_fail_hit;
      logic scalar_hit;
      logic seed_fail_hit;

      barrier_hit = barrier_valid_i && barrier_i.ctx == CTX_W'(c) && running_i[c] &&
          wait_i[c][CMD_ROUTINE];
      xmd_hit = xmd_done_valid_i && xmd_done_i.ctx == CTX_W'(c) && xmd_done_i.gen == gen_i[c];
      parse_hit = parse_done_valid_i && parse_done_i.ctx == CTX_W'(c) &&
          parse_done_i.gen == gen_i[c];
      out_hit = out_done_valid_i && out_done_i.ctx == CTX_W'(c) && out_done_i.gen == gen_i[c];
      page_hit = page_grant_valid_i && page_grant_i.ctx == CTX_W'(c) &&
          page_grant_i.gen == gen_i[c];
      dma_fail_hit = dma_fail_valid_i && dma_fail_i.ctx == CTX_W'(c) && dma_fail_i.gen == gen_i[c];
      parse_fail_hit = parse_fail_valid_i && parse_fail_i.ctx == CTX_W'(c) &&
          parse_fail_i.gen == gen_i[c];
      leg_fail_hit = leg_fail_valid_i && leg_fail_i.ctx == CTX_W'(c) && leg_fail_i.gen == gen_i[c];
      scalar_hit = scalar_taken_i && scalar_taken_req_i.ctx == CTX_W'(c) &&
          scalar_taken_req_i.gen == gen_i[c];
      seed_fail_hit = scalar_rsp_valid_i && scalar_rsp_i.fail && scalar_rsp_i.ctx == CTX_W'(c) &&
          scalar_rsp_i.gen == gen_i[c];

      wait_left_o[c] = wait_i[c] &
          ~{scalar_hit, page_hit, out_hit, parse_hit, xmd_hit, barrier_hit};
      row_done = running_i[c] && !fresh_i[c] && pending_i[c] == '0 && wait_left_o[c] == '0;
      abort_match_o[c] = abort_valid_i && running_i[c] && !no_return_i[c] &&
          tag_i[c] == abort_tag_i && !(row_done && phase_i[c].no_return);

      end_now_o[c] = running_i[c];
      advance_o[c] = 1'b0;
      if (barrier_hit && barrier_i.fail) begin
        end_status_o[c] = barrier_i.status;
      end else if (dma_fail_hit) begin
        end_status_o[c] = dma_fail_i.status;
      end else if (parse_fail_hit) begin
        end_status_o[c] = parse_fail_i.status;
      end else if (leg_fail_hit) begin
        end_status_o[c] = leg_fail_i.status;
      end else if (seed_fail_hit) begin
        end_status_o[c] = ST_NO_SEED;
      end else if (out_hit && wait_i[c][CMD_OUT] && out_done_i.err) begin
        end_status_o[c] = ST_BUS_ERROR;
      end else if (row_done && phase_i[c].last) begin
        end_status_o[c] = ST_OK;
      end else if (abort_match_o[c]) begin
        end_status_o[c] = ST_ABORTED;
      end else begin
        end_status_o[c] = ST_OK;
        end_now_o[c] = 1'b0;
        advance_o[c] = row_done;
      end
    end
  end

endmodule
