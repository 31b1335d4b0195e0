// G1 start properties of the job table without G1, bound into the unit for the M33 proof.
module hbv_jobs_m33_props (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    stage_valid_q,
    input logic                                                    stage_known,
    input logic                                                    stage_head_ok,
    input hbv_jobs_pkg::hbv_job_e                                  stage_job,
    input logic                                                    stage_affine,
    input logic                   [hbv_pkg::MAX_CONTEXTS-1:0]      running_q,
    input hbv_jobs_pkg::hbv_job_e [hbv_pkg::MAX_CONTEXTS-1:0]      job_q,
    input logic                   [hbv_pkg::MAX_CONTEXTS-1:0]      affine_q,
    input logic                   [hbv_pkg::MAX_CONTEXTS-1:0]      fresh_q,
    input logic                   [hbv_pkg::MAX_CONTEXTS-1:0][hbv_jobs_pkg::NUM_CMDS-1:0] pending_q,
    input logic                   [hbv_pkg::MAX_CONTEXTS-1:0][hbv_jobs_pkg::NUM_CMDS-1:0] commands,
    input logic                                                    issue_valid_q,
    input logic                   [                      2:0]      issue_port_q,
    input logic                   [                      7:0]      port_valid_q,
    input logic                                                    g1_start_valid_o
);

  import hbv_pkg::*;
  import hbv_jobs_pkg::*;

  localparam logic [2:0] PortG1 = 3'd2;

  logic started_q = 1'b0;

  // A job kind that the build without G1 admits: it never runs a G1 routine
  function automatic logic admitted(hbv_job_e job, logic affine);
    return job inside {JOB_HASH_G2, JOB_CHECK_G2} || (job == JOB_VERIFY_AGG && affine);
  endfunction

  // RESET IN THE FIRST CYCLE
  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // JOB KINDS AND PENDING COMMANDS
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!stage_valid_q || !stage_known || admitted(stage_job, stage_affine));
      assert (!stage_valid_q || !stage_head_ok || stage_known);
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (running_q[c]) assert (admitted(job_q[c], affine_q[c]));
        if (running_q[c] && !fresh_q[c]) assert ((pending_q[c] & ~commands[c]) == '0);
      end
    end
  end

  // NO G1 START
  // No command is issued to the G1 port, so its start request never rises and the ready that
  // the top level ties off is never sampled.
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!issue_valid_q || issue_port_q != PortG1);
      assert (!port_valid_q[PortG1]);
      assert (!g1_start_valid_o);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q) cover (issue_valid_q && running_q != '0);
  end

endmodule

bind hbv_jobs hbv_jobs_m33_props u_m33_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .stage_valid_q   (stage_valid_q),
    .stage_known     (stage_q.known),
    .stage_head_ok   (u_admit.stage_head_q == hbv_pkg::ST_OK),
    .stage_job       (stage_q.job),
    .stage_affine    (stage_q.kfmt_affine),
    .running_q       (running_q),
    .job_q           (job_q),
    .affine_q        (affine_q),
    .fresh_q         (fresh_q),
    .pending_q       (pending_q),
    .commands        (commands),
    .issue_valid_q   (issue_valid_q),
    .issue_port_q    (issue_port_q),
    .port_valid_q    (port_valid_q),
    .g1_start_valid_o(g1_start_valid_o)
);
