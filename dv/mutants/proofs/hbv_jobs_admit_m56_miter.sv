// The admission stage and its M56 mutant side by side on the same inputs, for the M56 proof.
module hbv_jobs_admit_m56_miter
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    head_valid_i,
    input logic                    desc_valid_i,
    input logic                    desc_drop_i,
    input hbv_desc_t               desc_i,
    input logic [ RING_IDX_W-1:0]  desc_index_i,
    input logic                    abort_valid_i,
    input logic [      TAG_W-1:0]  abort_tag_i,
    input logic                    const_locked_i,
    input logic [CONST_PARTS-1:0]  const_complete_i,
    input logic [  DST_SLOTS-1:0]  dst_valid_i,
    input logic                    drbg_instantiated_i,
    input logic [MAX_CONTEXTS-1:0] free_i,
    input logic                    closed_i
);

  typedef struct packed {
    logic            desc_ready;
    logic            stage_valid;
    logic            stage_pending;
    logic            head_rejected;
    hbv_job_stage_t  stage;
    hbv_job_params_t stage_params;
    hbv_status_e     stage_status;
    logic            stage_abort;
    logic            admit;
    logic [CTX_W-1:0] admit_ctx;
    logic            reject;
    logic            budget_valid;
    logic [CTX_W-1:0] budget_ctx;
    logic [31:0]     budget_bytes;
  } outputs_t;

  outputs_t gold_out, gate_out;

  // BOTH STAGES
  hbv_jobs_admit u_gold (
      .clk_i, .rst_ni, .head_valid_i, .desc_valid_i, .desc_drop_i, .desc_i, .desc_index_i,
      .abort_valid_i, .abort_tag_i, .const_locked_i, .const_complete_i, .dst_valid_i,
      .drbg_instantiated_i, .free_i, .closed_i,
      .desc_ready_o   (gold_out.desc_ready),
      .stage_valid_o  (gold_out.stage_valid),
      .stage_pending_o(gold_out.stage_pending),
      .head_rejected_o(gold_out.head_rejected),
      .stage_o        (gold_out.stage),
      .stage_params_o (gold_out.stage_params),
      .stage_status_o (gold_out.stage_status),
      .stage_abort_o  (gold_out.stage_abort),
      .admit_o        (gold_out.admit),
      .admit_ctx_o    (gold_out.admit_ctx),
      .reject_o       (gold_out.reject),
      .budget_valid_o (gold_out.budget_valid),
      .budget_ctx_o   (gold_out.budget_ctx),
      .budget_bytes_o (gold_out.budget_bytes)
  );

  hbv_jobs_admit_m56 u_gate (
      .clk_i, .rst_ni, .head_valid_i, .desc_valid_i, .desc_drop_i, .desc_i, .desc_index_i,
      .abort_valid_i, .abort_tag_i, .const_locked_i, .const_complete_i, .dst_valid_i,
      .drbg_instantiated_i, .free_i, .closed_i,
      .desc_ready_o   (gate_out.desc_ready),
      .stage_valid_o  (gate_out.stage_valid),
      .stage_pending_o(gate_out.stage_pending),
      .head_rejected_o(gate_out.head_rejected),
      .stage_o        (gate_out.stage),
      .stage_params_o (gate_out.stage_params),
      .stage_status_o (gate_out.stage_status),
      .stage_abort_o  (gate_out.stage_abort),
      .admit_o        (gate_out.admit),
      .admit_ctx_o    (gate_out.admit_ctx),
      .reject_o       (gate_out.reject),
      .budget_valid_o (gate_out.budget_valid),
      .budget_ctx_o   (gate_out.budget_ctx),
      .budget_bytes_o (gate_out.budget_bytes)
  );

  // RESET IN THE FIRST CYCLE
  // The registers without a reset start equal in both stages, as two copies of one design would.
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.stage_q == u_gate.stage_q);
      assume (u_gold.stage_head_q == u_gate.stage_head_q);
      assume (u_gold.stage_params_q == u_gate.stage_params_q);
      assume (u_gold.stage_status_q == u_gate.stage_status_q);
      assume (u_gold.budget_ctx_o == u_gate.budget_ctx_o);
      assume (u_gold.budget_bytes_o == u_gate.budget_bytes_o);
    end
  end

  // EQUAL STATE WHERE IT IS READ
  // The flags of an empty stage are read only to free it again, and a head sets all four.
  always @(posedge clk_i) begin
    if (started_q) begin
      assert (u_gold.stage_valid_q == u_gate.stage_valid_q);
      if (u_gold.stage_valid_q) begin
        assert (u_gold.stage_whole_q == u_gate.stage_whole_q);
        assert (u_gold.stage_rejected_q == u_gate.stage_rejected_q);
        assert (u_gold.stage_closed_q == u_gate.stage_closed_q);
      end
      assert (u_gold.stage_q == u_gate.stage_q);
      assert (u_gold.stage_head_q == u_gate.stage_head_q);
      assert (u_gold.stage_params_q == u_gate.stage_params_q);
      assert (u_gold.stage_status_q == u_gate.stage_status_q);
    end
  end

  // EQUAL OUTPUTS
  always @(posedge clk_i) begin
    if (started_q) assert (gold_out == gate_out);
  end

  // COVER
  // The reset value differs until the first head, and a head is then admitted.
  logic differed_q = 1'b0;

  always @(posedge clk_i) begin
    if (started_q && rst_ni && u_gold.stage_closed_q != u_gate.stage_closed_q) differed_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (started_q && rst_ni) cover (differed_q && gold_out.admit);
  end

endmodule
