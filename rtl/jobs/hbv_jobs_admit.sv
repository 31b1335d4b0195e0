// Descriptor stage: field checks, admission to a free context and the read budget.
module hbv_jobs_admit
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT,
    parameter type desc_t = hbv_desc_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Descriptor and host state
    input  logic                    desc_valid_i,
    output logic                    desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved descriptor bytes
    input  desc_t                   desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [ RING_IDX_W-1:0] desc_index_i,
    input  logic                    abort_valid_i,
    input  logic  [      TAG_W-1:0] abort_tag_i,
    input  logic                    const_locked_i,
    input  logic  [CONST_PARTS-1:0] const_complete_i,
    input  logic  [  DST_SLOTS-1:0] dst_valid_i,
    input  logic                    drbg_instantiated_i,

    // Context table
    input logic [MAX_CONTEXTS-1:0] free_i,
    input logic closed_i,  // completion of a rejected descriptor queued
    output logic stage_valid_o,
    output hbv_job_stage_t stage_o,
    output hbv_job_params_t stage_params_o,
    output hbv_status_e stage_status_o,
    output logic stage_abort_o,
    output logic admit_o,
    output logic [CTX_W-1:0] admit_ctx_o,
    output logic reject_o,

    // Read budget
    output logic             budget_valid_o,
    output logic [CTX_W-1:0] budget_ctx_o,
    output logic [     31:0] budget_bytes_o
);

  localparam int unsigned FastMaxCount = 128;
  localparam int unsigned AggMaxCount = Cfg.num_pairs - 1;  // the signature takes one pair
  localparam bit HasBatch = hbv_has_batch(Cfg);

  // VALIDATION
  logic            stage_valid_q;
  logic            stage_rejected_q;
  hbv_job_stage_t  stage_q;
  hbv_job_params_t stage_params_q;
  hbv_status_e     stage_status_q;
  hbv_status_e     check_status;
  logic            uses_keys;
  logic            uses_count;
  logic            uses_message;
  logic            hashes;
  logic            constants_ready;
  logic            count_bad;
  logic            seeded;
  logic            pair_limit;

  always_comb begin
    uses_keys = stage_q.job inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG, JOB_VERIFY_BATCH};
    uses_count = stage_q.job inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG, JOB_VERIFY_BATCH};
    uses_message = stage_q.job inside {JOB_HASH_G2, JOB_HASH_G1, JOB_VERIFY_FAST};
    hashes = hbv_job_uses_constants(stage_q.job);
    seeded = stage_q.job == JOB_VERIFY_BATCH;
    constants_ready = const_locked_i && hbv_job_part_complete(stage_q.job, const_complete_i);
    pair_limit = stage_q.job inside {JOB_VERIFY_AGG, JOB_VERIFY_BATCH};
    count_bad = (stage_q.count == '0) ||
        (stage_q.count > (pair_limit ? 16'(AggMaxCount) : 16'(FastMaxCount)));

    if (!stage_q.known) check_status = ST_INVALID;
    else if (uses_keys && stage_q.kfmt_bad) check_status = ST_INVALID;
    else if (uses_count && count_bad) check_status = ST_INVALID;
    else if (uses_message && stage_q.msg_len > MSG_LEN_W'(MSG_MAX_BYTES))
      check_status = ST_BAD_LENGTH;
    else if (hashes && (stage_q.dst_slot >= 8'(DST_SLOTS) ||
                        !dst_valid_i[stage_q.dst_slot[DST_SLOT_W-1:0]]))
      check_status = ST_BAD_DST;
    else if (hashes && !constants_ready) check_status = ST_NO_CONSTANTS;
    else if (seeded && !drbg_instantiated_i) check_status = ST_NO_SEED;
    else check_status = ST_OK;
  end

  // ADMISSION
  logic             admit;
  logic [CTX_W-1:0] admit_ctx;
  logic             reject;
  logic             stage_abort;
  logic [  JOB_W:0] opcode_decoded;

  always_comb begin
    admit_ctx = '0;
    for (int unsigned c = MAX_CONTEXTS; c > 0; c--) begin
      if (free_i[c-1]) admit_ctx = CTX_W'(c - 1);
    end
  end

  assign desc_ready_o = !stage_valid_q;
  // A descriptor waiting for a context is aborted like a running job of its tag.
  assign stage_abort = abort_valid_i && stage_valid_q && !stage_rejected_q &&
      (check_status == ST_OK) && stage_q.tag == abort_tag_i;
  assign reject = stage_valid_q && !stage_rejected_q && ((check_status != ST_OK) || stage_abort);
  assign admit = stage_valid_q && !stage_rejected_q && (check_status == ST_OK) && !stage_abort &&
      (|free_i);
  assign opcode_decoded = hbv_job_decode(desc_i.opcode, desc_i.kfmt, Cfg.has_pairing, Cfg.has_g1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
    end else if (desc_valid_i && desc_ready_o) begin
      stage_valid_q    <= 1'b1;
      stage_rejected_q <= 1'b0;
    end else if (admit || closed_i) begin
      stage_valid_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
    end else if (reject) begin
      stage_rejected_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i && desc_ready_o) begin
      stage_q.known <= opcode_decoded[JOB_W];
      stage_q.job <= hbv_job_e'(opcode_decoded[JOB_W-1:0]);
      stage_q.tag <= desc_i.tag;
      // CHECK_G1 always reads a compressed key, so only VERIFY jobs take the key format.
      stage_q.kfmt_affine <= (desc_i.kfmt == KFMT_AFFINE_TRUSTED) &&
          (hbv_job_e'(opcode_decoded[JOB_W-1:0]) inside
           {JOB_VERIFY_FAST, JOB_VERIFY_AGG, JOB_VERIFY_BATCH});
      stage_q.kfmt_bad <= (desc_i.kfmt > KFMT_AFFINE_TRUSTED);
      stage_q.count <= desc_i.count;
      stage_q.dst_slot <= desc_i.dst_slot;
      stage_q.msg_len <= desc_i.msg_len;
      stage_q.ring_index <= desc_index_i;
      stage_params_q <= '{
          out_addr: desc_i.out_addr,
          sig_addr: desc_i.sig_addr,
          key_addr: desc_i.key_addr,
          msg_addr: desc_i.msg_addr
      };
    end
    if (reject) stage_status_q <= stage_abort ? ST_ABORTED : check_status;
  end

  // READ BUDGET
  // Pass 1 and pass 2 each read every encoding and record once. A VERIFY_AGG reads each record
  // and its key a third time to check every key before it takes pages, and its message length
  // comes from the record, so the budget allows the longest message for each pair. A
  // VERIFY_BATCH reads each key and signature twice and each record five times: with its key
  // and with its signature in pass 1 and again in the checks, then alone for its message.
  localparam int unsigned BudgetW = 20;  // 127 * (192 + 160 + 192 + 4096) at most

  logic [BudgetW-1:0] budget_bytes;
  logic [BudgetW-1:0] key_bytes;
  logic [BudgetW-1:0] count_wide;

  assign count_wide = BudgetW'(stage_q.count[COUNT_W-1:0]);
  assign key_bytes  = stage_q.kfmt_affine ? (count_wide << 7) + (count_wide << 6) :
                                            (count_wide << 6) + (count_wide << 5);

  always_comb begin
    case (stage_q.job)
      JOB_HASH_G2, JOB_HASH_G1: budget_bytes = BudgetW'(stage_q.msg_len);
      JOB_CHECK_G1: budget_bytes = BudgetW'(32'd96);
      JOB_CHECK_G2: budget_bytes = BudgetW'(32'd192);
      JOB_VERIFY_FAST: budget_bytes = BudgetW'(32'd192) + key_bytes + BudgetW'(stage_q.msg_len);
      JOB_VERIFY_BATCH:
      budget_bytes = key_bytes + (count_wide << 12) + (count_wide << 8) + (count_wide << 6) +
          (count_wide << 5);
      default:
      budget_bytes = BudgetW'(32'd192) + key_bytes + (key_bytes >> 1) + (count_wide << 12) +
          (count_wide << 6) + (count_wide << 5);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) budget_valid_o <= 1'b0;
    else budget_valid_o <= admit;
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      budget_ctx_o   <= admit_ctx;
      budget_bytes_o <= 32'(budget_bytes);
    end
  end

  // STAGE TO THE CONTEXT TABLE
  assign stage_valid_o  = stage_valid_q;
  assign stage_o        = stage_q;
  assign stage_params_o = stage_params_q;
  assign stage_status_o = stage_status_q;
  assign stage_abort_o  = stage_abort;
  assign admit_o        = admit;
  assign admit_ctx_o    = admit_ctx;
  assign reject_o       = reject;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit && reject));
  a_admit_constants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit && hashes |-> constants_ready);
  a_admit_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> Cfg.has_g1 || !(stage_q.job inside {JOB_HASH_G1, JOB_CHECK_G1, JOB_VERIFY_FAST}));
  a_admit_batch_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> HasBatch || stage_q.job != JOB_VERIFY_BATCH);
  a_admit_seeded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit && stage_q.job == JOB_VERIFY_BATCH |-> drbg_instantiated_i);
`endif

endmodule
