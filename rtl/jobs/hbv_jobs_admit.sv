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
    input  logic                    head_valid_i,  // first 16 bytes of the entry in desc_i
    input  logic                    desc_valid_i,
    output logic                    desc_ready_o,
    input  logic                    desc_drop_i,   // the entry ended with no descriptor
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
    output logic stage_pending_o,  // staged, completion not yet queued
    output logic head_rejected_o,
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

  // HEAD CHECKS
  // The opcode, kfmt, count and msg_len checks are decided from the entry's first beat, before
  // the stage register, so that a failing head is rejected without waiting for the rest.
  logic              head_uses_keys;
  logic              head_uses_message;
  logic              head_count_bad;
  logic [JOB_W:0]    opcode_decoded;
  hbv_job_e          head_job;
  hbv_status_e       head_status;

  assign opcode_decoded = hbv_job_decode(desc_i.opcode, desc_i.kfmt, Cfg.has_pairing, Cfg.has_g1);
  assign head_job = hbv_job_e'(opcode_decoded[JOB_W-1:0]);

  always_comb begin
    head_uses_keys = head_job inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG, JOB_VERIFY_BATCH};
    head_uses_message = head_job inside {JOB_HASH_G2, JOB_HASH_G1, JOB_VERIFY_FAST};
    head_count_bad = (desc_i.count == '0) ||
        (desc_i.count > ((head_job inside {JOB_VERIFY_AGG, JOB_VERIFY_BATCH}) ?
                         16'(AggMaxCount) : 16'(FastMaxCount)));

    if (!opcode_decoded[JOB_W]) head_status = ST_INVALID;
    else if (head_uses_keys && desc_i.kfmt > KFMT_AFFINE_TRUSTED) head_status = ST_INVALID;
    else if (head_uses_keys && head_count_bad) head_status = ST_INVALID;
    else if (head_uses_message && desc_i.msg_len > MSG_LEN_W'(MSG_MAX_BYTES))
      head_status = ST_BAD_LENGTH;
    else head_status = ST_OK;
  end

  // VALIDATION
  logic            stage_valid_q;
  logic            stage_whole_q;  // the rest of the entry has arrived
  logic            stage_rejected_q;
  logic            stage_closed_q;  // completion of the rejected stage queued
  hbv_job_stage_t  stage_q;
  hbv_job_params_t stage_params_q;
  hbv_status_e     stage_head_q;
  hbv_status_e     stage_status_q;
  hbv_status_e     check_status;
  logic            hashes;
  logic            constants_ready;
  logic            seeded;

  always_comb begin
    hashes = hbv_job_uses_constants(stage_q.job);
    seeded = stage_q.job == JOB_VERIFY_BATCH;
    constants_ready = const_locked_i && hbv_job_part_complete(stage_q.job, const_complete_i);

    if (stage_head_q != ST_OK) check_status = stage_head_q;
    else if (hashes && (stage_q.dst_slot >= 8'(DST_SLOTS) ||
                        !dst_valid_i[stage_q.dst_slot[DST_SLOT_W-1:0]]))
      check_status = ST_BAD_DST;
    else if (hashes && !constants_ready) check_status = ST_NO_CONSTANTS;
    else if (seeded && !drbg_instantiated_i) check_status = ST_NO_SEED;
    else check_status = ST_OK;
  end

  // ADMISSION
  // A head that fails is rejected at once. Its stage stays taken until the entry's read has
  // ended as well, so that nothing of that entry reaches the stage as a new descriptor. A head
  // that passes waits for the rest of its entry, and is dropped if the rest fails to arrive.
  logic             admit;
  logic [CTX_W-1:0] admit_ctx;
  logic             reject;
  logic             stage_abort;
  logic             stage_open;
  logic             head_bad;
  logic             discard;
  logic             stage_free;

  always_comb begin
    admit_ctx = '0;
    for (int unsigned c = MAX_CONTEXTS; c > 0; c--) begin
      if (free_i[c-1]) admit_ctx = CTX_W'(c - 1);
    end
  end

  assign head_bad = stage_head_q != ST_OK;
  assign stage_open = stage_valid_q && !stage_rejected_q && !stage_closed_q;
  assign desc_ready_o = stage_valid_q && !stage_whole_q;
  // A descriptor waiting for a context is aborted like a running job of its tag.
  assign stage_abort = abort_valid_i && stage_open && stage_whole_q && (check_status == ST_OK) &&
      stage_q.tag == abort_tag_i;
  assign reject = stage_open && (head_bad || (stage_whole_q && ((check_status != ST_OK) ||
      stage_abort)));
  assign admit = stage_open && stage_whole_q && (check_status == ST_OK) && !stage_abort &&
      (|free_i);
  assign discard = desc_drop_i && !head_bad;
  assign stage_free = admit || discard ||
      ((closed_i || stage_closed_q) && (stage_whole_q || desc_drop_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= 1'b0;
      stage_whole_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
      stage_closed_q   <= 1'b0;
    end else if (head_valid_i) begin
      stage_valid_q    <= 1'b1;
      stage_whole_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
      stage_closed_q   <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q    <= 1'b0;
      stage_whole_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
      stage_closed_q   <= 1'b0;
    end else begin
      if ((desc_valid_i && desc_ready_o) || desc_drop_i) stage_whole_q <= 1'b1;
      if (reject) stage_rejected_q <= 1'b1;
      if (closed_i) begin
        stage_rejected_q <= 1'b0;
        stage_closed_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_valid_i) begin
      stage_q.known <= opcode_decoded[JOB_W];
      stage_q.job <= head_job;
      stage_q.tag <= desc_i.tag;
      // CHECK_G1 always reads a compressed key, so only VERIFY jobs take the key format.
      stage_q.kfmt_affine <= (desc_i.kfmt == KFMT_AFFINE_TRUSTED) && head_uses_keys;
      stage_q.kfmt_bad <= (desc_i.kfmt > KFMT_AFFINE_TRUSTED);
      stage_q.count <= desc_i.count;
      stage_q.dst_slot <= desc_i.dst_slot;
      stage_q.msg_len <= desc_i.msg_len;
      stage_q.ring_index <= desc_index_i;
      stage_head_q <= head_status;
    end
    if (desc_valid_i && desc_ready_o) begin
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
  assign stage_valid_o   = stage_valid_q;
  assign stage_pending_o = stage_valid_q && !stage_closed_q;
  assign head_rejected_o = stage_valid_q && head_bad;
  assign stage_o         = stage_q;
  assign stage_params_o  = stage_params_q;
  assign stage_status_o  = stage_status_q;
  assign stage_abort_o   = stage_abort;
  assign admit_o         = admit;
  assign admit_ctx_o     = admit_ctx;
  assign reject_o        = reject;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit && reject));
  a_head_stage_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_i |-> !stage_valid_q);
  a_rest_of_passed_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i |-> stage_valid_q && !stage_whole_q && !head_bad);
  a_drop_of_held_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_drop_i |-> stage_valid_q && !stage_whole_q && !(desc_valid_i && desc_ready_o));
  a_head_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && head_bad |-> stage_rejected_q || stage_closed_q || reject);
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
