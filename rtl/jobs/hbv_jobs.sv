// Job table: admission, phase sequencing, commit order and drain of every context.
module hbv_jobs
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT,
    parameter type desc_t = hbv_desc_t,
    parameter type cpl_t = hbv_cpl_t,
    parameter type start_t = hbv_start_t,
    parameter type barrier_t = hbv_barrier_t,
    parameter type fail_t = hbv_fail_t,
    parameter type xmd_start_t = hbv_xmd_start_t,
    parameter type done_t = hbv_done_t,
    parameter type parse_cmd_t = hbv_parse_cmd_t,
    parameter type out_req_t = hbv_out_req_t,
    parameter type out_done_t = hbv_out_done_t,
    parameter type page_req_t = hbv_page_req_t,
    parameter type record_msg_t = hbv_record_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Descriptors, completions and host controls
    input  logic                   desc_valid_i,
    output logic                   desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved descriptor bytes
    input  desc_t                  desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [RING_IDX_W-1:0] desc_index_i,
    output logic                   cpl_valid_o,
    input  logic                   cpl_ready_i,
    output cpl_t                   cpl_o,
    input  logic                   abort_valid_i,
    input  logic  [     TAG_W-1:0] abort_tag_i,
    output logic                   jobs_busy_o,
    input  logic                   const_locked_i,
    input  logic  [ DST_SLOTS-1:0] dst_valid_i,
    output logic                   log_valid_o,
    output logic  [           7:0] log_code_o,
    output logic  [          23:0] log_info_o,

    // Routine starts
    output logic   map_start_valid_o,
    input  logic   map_start_ready_i,
    output start_t map_start_o,
    output logic   g2_start_valid_o,
    input  logic   g2_start_ready_i,
    output start_t g2_start_o,
    output logic   g1_start_valid_o,
    input  logic   g1_start_ready_i,
    output start_t g1_start_o,
    output logic   pair_start_valid_o,
    input  logic   pair_start_ready_i,
    output start_t pair_start_o,

    // Barriers from the scheduler
    input  logic     barrier_valid_i,
    output logic     barrier_ready_o,
    input  barrier_t barrier_i,

    // Failure reports
    input logic  dma_fail_valid_i,
    input fail_t dma_fail_i,
    input logic  parse_fail_valid_i,
    input fail_t parse_fail_i,
    input logic  leg_fail_valid_i,
    input fail_t leg_fail_i,

    // Message expansion
    output logic       xmd_start_valid_o,
    input  logic       xmd_start_ready_i,
    output xmd_start_t xmd_start_o,
    input  logic       xmd_done_valid_i,
    input  done_t      xmd_done_i,

    // Parser commands and result write
    output logic        parse_cmd_valid_o,
    input  logic        parse_cmd_ready_i,
    output parse_cmd_t  parse_cmd_o,
    input  logic        parse_done_valid_i,
    input  done_t       parse_done_i,
    input  logic        record_msg_valid_i,
    input  record_msg_t record_msg_i,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output out_req_t    out_o,
    input  logic        out_done_valid_i,
    input  out_done_t   out_done_i,

    // Pool pages, released by the flush of the context
    output logic      page_req_valid_o,
    input  logic      page_req_ready_i,
    output page_req_t page_req_o,
    input  logic      page_grant_valid_i,
    input  done_t     page_grant_i,

    // Read budget
    output logic             budget_valid_o,
    output logic [CTX_W-1:0] budget_ctx_o,
    output logic [     31:0] budget_bytes_o,

    // Flush and drain
    output logic                    flush_valid_o,
    output logic [       CTX_W-1:0] flush_ctx_o,
    input  logic [MAX_CONTEXTS-1:0] sched_idle_i,
    input  logic [MAX_CONTEXTS-1:0] orf_idle_i,
    input  logic [MAX_CONTEXTS-1:0] fmul_idle_i,
    input  logic [MAX_CONTEXTS-1:0] dma_idle_i,
    input  logic [MAX_CONTEXTS-1:0] parse_idle_i,
    input  logic [MAX_CONTEXTS-1:0] xmd_idle_i,
    input  logic [MAX_CONTEXTS-1:0] map_idle_i,
    input  logic [MAX_CONTEXTS-1:0] g2_idle_i,
    input  logic [MAX_CONTEXTS-1:0] g1_idle_i,
    input  logic [MAX_CONTEXTS-1:0] pair_idle_i,

    output logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen_o
);

  // CONSTANTS AND TYPES
  localparam int unsigned NumCtx = Cfg.num_contexts;
  localparam int unsigned Slots = MAX_CONTEXTS + 1;  // contexts, then the rejected descriptor
  localparam int unsigned SlotW = $clog2(Slots);
  localparam logic [SlotW-1:0] RejectSlot = SlotW'(MAX_CONTEXTS);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
  localparam int unsigned CplDepth = 2;
  localparam logic [LB_SLOT_W-1:0] FirstPointSlot = LB_SLOT_W'(8);
  localparam int unsigned FastMaxCount = 128;
  localparam int unsigned AggMaxCount = Cfg.num_pairs - 1;  // the signature takes one pair

  // command bits of a phase row, also the order of issue within one context
  localparam int unsigned CmdRoutine = 0;
  localparam int unsigned CmdXmd = 1;
  localparam int unsigned CmdParse = 2;
  localparam int unsigned CmdOut = 3;
  localparam int unsigned CmdPages = 4;
  localparam int unsigned NumCmds = 5;

  // output ports, the four microcode units first in unit order
  localparam int unsigned PortMap = 0;
  localparam int unsigned PortG2 = 1;
  localparam int unsigned PortG1 = 2;
  localparam int unsigned PortPair = 3;
  localparam int unsigned PortXmd = 4;
  localparam int unsigned PortParse = 5;
  localparam int unsigned PortOut = 6;
  localparam int unsigned PortPages = 7;
  localparam int unsigned NumPorts = 8;
  localparam int unsigned PortW = 3;

  // descriptor addresses, kept in the parameter RAM
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] sig_addr;
    logic [AXI_ADDR_W-1:0] key_addr;
    logic [AXI_ADDR_W-1:0] msg_addr;
  } params_t;

  // VALIDATION
  typedef struct packed {
    logic                  known;
    hbv_job_e              job;
    logic [TAG_W-1:0]      tag;
    logic                  kfmt_affine;
    logic                  kfmt_bad;
    logic [15:0]           count;
    logic [7:0]            dst_slot;
    logic [MSG_LEN_W-1:0]  msg_len;
    logic [RING_IDX_W-1:0] ring_index;
  } stage_t;

  logic        stage_valid_q;
  logic        stage_rejected_q;
  stage_t      stage_q;
  params_t     stage_params_q;
  hbv_status_e stage_status_q;
  hbv_status_e check_status;
  logic        uses_keys;
  logic        uses_count;
  logic        uses_message;
  logic        hashes;
  logic        count_bad;

  always_comb begin
    uses_keys = stage_q.job inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG};
    uses_count = stage_q.job inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG};
    uses_message = stage_q.job inside {JOB_HASH_G2, JOB_VERIFY_FAST};
    hashes = stage_q.job inside {JOB_HASH_G2, JOB_VERIFY_FAST, JOB_VERIFY_AGG};
    count_bad = (stage_q.count == '0) ||
        (stage_q.count > ((stage_q.job == JOB_VERIFY_AGG) ? 16'(AggMaxCount) : 16'(FastMaxCount)));

    if (!stage_q.known) check_status = ST_INVALID;
    else if (uses_keys && stage_q.kfmt_bad) check_status = ST_INVALID;
    else if (uses_count && count_bad) check_status = ST_INVALID;
    else if (uses_message && stage_q.msg_len > MSG_LEN_W'(MSG_MAX_BYTES))
      check_status = ST_BAD_LENGTH;
    else if (hashes && (stage_q.dst_slot >= 8'(DST_SLOTS) ||
                        !dst_valid_i[stage_q.dst_slot[DST_SLOT_W-1:0]]))
      check_status = ST_BAD_DST;
    else if (hashes && !const_locked_i) check_status = ST_NO_CONSTANTS;
    else check_status = ST_OK;
  end

  // CONTEXT STATE
  logic        [MAX_CONTEXTS-1:0]                 busy_q;  // admitted and not yet drained
  logic        [MAX_CONTEXTS-1:0]                 running_q;  // admitted and not yet committed
  logic        [MAX_CONTEXTS-1:0]                 fresh_q;  // row entered, commands not yet loaded
  logic        [MAX_CONTEXTS-1:0]                 no_return_q;
  logic        [MAX_CONTEXTS-1:0]                 flush_due_q;
  logic        [MAX_CONTEXTS-1:0][     GEN_W-1:0] gen_q;
  logic        [MAX_CONTEXTS-1:0][ JOB_ROW_W-1:0] row_q;
  logic        [MAX_CONTEXTS-1:0][   NumCmds-1:0] pending_q;
  logic        [MAX_CONTEXTS-1:0][   NumCmds-1:0] wait_q;
  logic        [MAX_CONTEXTS-1:0][   SettleW-1:0] settle_q;
  hbv_status_e [MAX_CONTEXTS-1:0]                 status_q;
  hbv_job_e    [MAX_CONTEXTS-1:0]                 job_q;
  logic        [MAX_CONTEXTS-1:0]                 affine_q;
  logic        [MAX_CONTEXTS-1:0][   COUNT_W-1:0] count_q;
  logic        [MAX_CONTEXTS-1:0][     TAG_W-1:0] tag_q;
  logic        [MAX_CONTEXTS-1:0][RING_IDX_W-1:0] ring_index_q;
  logic        [MAX_CONTEXTS-1:0][ MSG_LEN_W-1:0] msg_len_q;
  logic        [MAX_CONTEXTS-1:0][AXI_ADDR_W-1:0] record_addr_q;  // message of the current record
  logic        [MAX_CONTEXTS-1:0][   COUNT_W-1:0] record_q;
  logic        [MAX_CONTEXTS-1:0]                 record_seen_q;
  logic        [MAX_CONTEXTS-1:0][DST_SLOT_W-1:0] dst_slot_q;

  hbv_phase_t  [MAX_CONTEXTS-1:0]                 phase;
  logic        [MAX_CONTEXTS-1:0][   NumCmds-1:0] commands;
  logic        [MAX_CONTEXTS-1:0]                 idle_all;
  logic        [MAX_CONTEXTS-1:0]                 free;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_context
    assign phase[c] = hbv_job_phase(job_q[c], row_q[c], Cfg.has_g1);
    assign commands[c] = {
      phase[c].pages && hbv_pages_for(count_q[c]) != '0,
      phase[c].out,
      phase[c].parse,
      phase[c].xmd,
      phase[c].routine && !(phase[c].screen && affine_q[c] && !Cfg.has_g1)
    };
    assign idle_all[c] = sched_idle_i[c] && orf_idle_i[c] && fmul_idle_i[c] && dma_idle_i[c] &&
        parse_idle_i[c] && xmd_idle_i[c] && map_idle_i[c] && g2_idle_i[c] && g1_idle_i[c] &&
        pair_idle_i[c];
    assign free[c] = (c < NumCtx) && !busy_q[c] && idle_all[c];
  end

  // ADMISSION
  logic             admit;
  logic [CTX_W-1:0] admit_ctx;
  logic             reject;
  logic             stage_abort;
  logic             stage_closed;
  logic [  JOB_W:0] opcode_decoded;

  always_comb begin
    admit_ctx = '0;
    for (int unsigned c = MAX_CONTEXTS; c > 0; c--) begin
      if (free[c-1]) admit_ctx = CTX_W'(c - 1);
    end
  end

  assign desc_ready_o = !stage_valid_q;
  // A descriptor waiting for a context is aborted like a running job of its tag.
  assign stage_abort = abort_valid_i && stage_valid_q && !stage_rejected_q &&
      (check_status == ST_OK) && stage_q.tag == abort_tag_i;
  assign reject = stage_valid_q && !stage_rejected_q && ((check_status != ST_OK) || stage_abort);
  assign admit = stage_valid_q && !stage_rejected_q && (check_status == ST_OK) && !stage_abort &&
      (|free);
  assign opcode_decoded = hbv_job_decode(desc_i.opcode, desc_i.kfmt, Cfg.has_pairing, Cfg.has_g1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= 1'b0;
      stage_rejected_q <= 1'b0;
    end else if (desc_valid_i && desc_ready_o) begin
      stage_valid_q    <= 1'b1;
      stage_rejected_q <= 1'b0;
    end else if (admit || stage_closed) begin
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
          (hbv_job_e'(opcode_decoded[JOB_W-1:0]) inside {JOB_VERIFY_FAST, JOB_VERIFY_AGG});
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
  // comes from the record, so the budget allows the longest message for each pair.
  localparam int unsigned BudgetW = 20;  // 192 + 127 * 4480 at most

  logic [BudgetW-1:0] budget_bytes;
  logic [BudgetW-1:0] key_bytes;
  logic [BudgetW-1:0] count_wide;

  assign count_wide = BudgetW'(stage_q.count[COUNT_W-1:0]);
  assign key_bytes  = stage_q.kfmt_affine ? (count_wide << 7) + (count_wide << 6) :
                                            (count_wide << 6) + (count_wide << 5);

  always_comb begin
    case (stage_q.job)
      JOB_HASH_G2: budget_bytes = BudgetW'(stage_q.msg_len);
      JOB_CHECK_G1: budget_bytes = BudgetW'(32'd96);
      JOB_CHECK_G2: budget_bytes = BudgetW'(32'd192);
      JOB_VERIFY_FAST: budget_bytes = BudgetW'(32'd192) + key_bytes + BudgetW'(stage_q.msg_len);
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

  // PARAMETER RAM
  logic                issue_grant;
  logic    [CTX_W-1:0] issue_ctx;
  params_t             params;

  // Only a running context issues and only a free one is admitted, so the addresses differ.
  hbv_ram_1r1w #(
      .Width      ($bits(params_t)),
      .Depth      (MAX_CONTEXTS),
      .NoCollision(1'b1)
  ) u_params (
      .clk_i  (clk_i),
      .we_i   (admit),
      .waddr_i(admit_ctx),
      .wdata_i(stage_params_q),
      .re_i   (issue_grant),
      .raddr_i(issue_ctx),
      .rdata_o(params)
  );

  // COMMAND ISSUE
  // One command per cycle is chosen among the contexts, its descriptor fields are read in the
  // next cycle, and the command is placed in the output register of its port.
  logic       [    NumPorts-1:0]              port_valid_q;
  logic       [    NumPorts-1:0][  CTX_W-1:0] port_ctx;
  logic       [    NumPorts-1:0]              port_ready;
  logic       [    NumPorts-1:0]              port_free;
  logic       [MAX_CONTEXTS-1:0][NumCmds-1:0] issuable;
  logic       [MAX_CONTEXTS-1:0]              issue_request;
  logic                                       issue_any;
  logic       [     NumCmds-1:0]              issue_command;
  logic       [       PortW-1:0]              issue_port;
  logic                                       issue_valid_q;
  logic       [       CTX_W-1:0]              issue_ctx_q;
  logic       [     NumCmds-1:0]              issue_command_q;
  logic       [       PortW-1:0]              issue_port_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the row is kept whole, the payload uses part of it
  hbv_phase_t                                 issue_phase_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       load;
  start_t     [             3:0]              start_q;
  xmd_start_t                                 xmd_q;
  parse_cmd_t                                 parse_q;
  out_req_t                                   out_q;
  page_req_t                                  page_q;

  assign port_ready = {
    page_req_ready_i,
    out_ready_i,
    parse_cmd_ready_i,
    xmd_start_ready_i,
    pair_start_ready_i,
    g1_start_ready_i,
    g2_start_ready_i,
    map_start_ready_i
  };

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_free[p] = !port_valid_q[p] && !(issue_valid_q && int'(issue_port_q) == p);
  end

  for (genvar u = 0; u < 4; u++) begin : g_start_ctx
    assign port_ctx[u] = start_q[u].ctx;
  end
  assign port_ctx[PortXmd]   = xmd_q.ctx;
  assign port_ctx[PortParse] = parse_q.ctx;
  assign port_ctx[PortOut]   = out_q.ctx;
  assign port_ctx[PortPages] = page_q.ctx;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_issuable
    assign issuable[c] = pending_q[c] & {
      port_free[PortPages],
      port_free[PortOut],
      port_free[PortParse],
      port_free[PortXmd],
      port_free[PortW'(phase[c].unit)]
    };
    assign issue_request[c] = running_q[c] && !fresh_q[c] && (|issuable[c]);
  end

  hbv_jobs_arbiter #(
      .Width(MAX_CONTEXTS)
  ) u_issue_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .advance_i(1'b1),
      .valid_o  (issue_any),
      .index_o  (issue_ctx)
  );

  assign issue_grant = issue_any;

  always_comb begin
    issue_command = '0;
    for (int unsigned k = NumCmds; k > 0; k--) begin
      if (issuable[issue_ctx][k-1]) issue_command = NumCmds'(1'b1) << (k - 1);
    end
    case (1'b1)
      issue_command[CmdXmd]: issue_port = PortW'(PortXmd);
      issue_command[CmdParse]: issue_port = PortW'(PortParse);
      issue_command[CmdOut]: issue_port = PortW'(PortOut);
      issue_command[CmdPages]: issue_port = PortW'(PortPages);
      default: issue_port = PortW'(phase[issue_ctx].unit);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_valid_q <= 1'b0;
    else issue_valid_q <= issue_grant;
  end

  always_ff @(posedge clk_i) begin
    if (issue_grant) begin
      issue_ctx_q     <= issue_ctx;
      issue_command_q <= issue_command;
      issue_port_q    <= issue_port;
      issue_phase_q   <= phase[issue_ctx];
    end
  end

  // OUTPUT REGISTERS
  // A command whose job committed while its fields were read is dropped here. A command
  // already in its output register stays until taken, and the flush of its context waits.
  logic [COUNT_W-1:0] routine_count;
  logic [COUNT_W-1:0] parse_count;
  logic [  GEN_W-1:0] issue_gen;
  logic [COUNT_W-1:0] issue_n;

  logic [AXI_ADDR_W-1:0] record_offset;

  assign load = issue_valid_q && running_q[issue_ctx_q];
  assign record_offset = AXI_ADDR_W'(record_q[issue_ctx_q]) << 5;
  assign issue_gen = gen_q[issue_ctx_q];
  assign issue_n = count_q[issue_ctx_q];

  logic [PAIR_SLOT_W-1:0] start_pair;

  always_comb begin
    case (issue_phase_q.pair)
      PAIR_NUMBER_FIRST_DATA: start_pair = PAIR_SLOT_W'(PAIR_FIRST_DATA);
      PAIR_NUMBER_RECORD: start_pair = record_q[issue_ctx_q] + 1'b1;
      default: start_pair = PAIR_SLOT_W'(PAIR_SIG);
    endcase
    case (issue_phase_q.routine_count)
      AMOUNT_ONE: routine_count = COUNT_W'(1'b1);
      AMOUNT_TWO: routine_count = COUNT_W'(2'd2);
      AMOUNT_N: routine_count = issue_n;
      default: routine_count = issue_n + COUNT_W'(1'b1);
    endcase
    parse_count = (issue_phase_q.parse_count == AMOUNT_N) ? issue_n : COUNT_W'(1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (load && issue_port_q == PortW'(p)) port_valid_q[p] <= 1'b1;
        else if (port_ready[p]) port_valid_q[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int unsigned u = 0; u < 4; u++) begin
        if (issue_port_q == PortW'(u)) begin
          start_q[u] <= '{
              ctx: issue_ctx_q,
              gen: issue_gen,
              routine: issue_phase_q.routine_id,
              count: routine_count,
              kfmt_affine: affine_q[issue_ctx_q],
              pair: start_pair
          };
        end
      end
      if (issue_port_q == PortW'(PortXmd)) begin
        xmd_q <= '{
            ctx: issue_ctx_q,
            gen: issue_gen,
            msg_addr: issue_phase_q.per_record ? record_addr_q[issue_ctx_q] : params.msg_addr,
            msg_len: msg_len_q[issue_ctx_q],
            dst_slot: dst_slot_q[issue_ctx_q]
        };
      end
      if (issue_port_q == PortW'(PortParse)) begin
        parse_q.ctx   <= issue_ctx_q;
        parse_q.gen   <= issue_gen;
        // A screen reads the first pass from the load buffer, so that pass writes it too.
        parse_q.pass2 <= issue_phase_q.parse_pass2 || (issue_phase_q.routine &&
            !(issue_phase_q.screen && affine_q[issue_ctx_q] && !Cfg.has_g1));
        parse_q.count <= issue_phase_q.per_record ? COUNT_W'(1'b1) : parse_count;
        parse_q.slot  <= FirstPointSlot;
        parse_q.key_affine <= affine_q[issue_ctx_q];
        case (issue_phase_q.parse_source)
          SOURCE_SIG: begin
            parse_q.enc  <= ENC_G2_COMPRESSED;
            parse_q.addr <= params.sig_addr;
          end
          SOURCE_KEY: begin
            parse_q.enc  <= affine_q[issue_ctx_q] ? ENC_G1_AFFINE : ENC_G1_COMPRESSED;
            parse_q.addr <= params.key_addr;
          end
          default: begin
            parse_q.enc  <= ENC_PAIR_RECORD;
            parse_q.addr <= issue_phase_q.per_record ? params.key_addr + record_offset :
                                                        params.key_addr;
          end
        endcase
      end
      if (issue_port_q == PortW'(PortOut)) begin
        out_q <= '{ctx: issue_ctx_q, gen: issue_gen, out_addr: params.out_addr};
      end
      if (issue_port_q == PortW'(PortPages)) begin
        page_q <= '{ctx: issue_ctx_q, gen: issue_gen, pages: hbv_pages_for(issue_n)};
      end
    end
  end

  assign map_start_valid_o  = port_valid_q[PortMap];
  assign g2_start_valid_o   = port_valid_q[PortG2];
  assign g1_start_valid_o   = port_valid_q[PortG1];
  assign pair_start_valid_o = port_valid_q[PortPair];
  assign xmd_start_valid_o  = port_valid_q[PortXmd];
  assign parse_cmd_valid_o  = port_valid_q[PortParse];
  assign out_valid_o        = port_valid_q[PortOut];
  assign map_start_o        = start_q[PortMap];
  assign g2_start_o         = start_q[PortG2];
  assign g1_start_o         = start_q[PortG1];
  assign pair_start_o       = start_q[PortPair];
  assign xmd_start_o        = xmd_q;
  assign parse_cmd_o        = parse_q;
  assign out_o              = out_q;
  assign page_req_valid_o   = port_valid_q[PortPages];
  assign page_req_o         = page_q;

  // A context is held from flush while a command of it waits in the issue pipeline.
  logic [MAX_CONTEXTS-1:0] held;

  always_comb begin
    held = '0;
    if (issue_valid_q) held[issue_ctx_q] = 1'b1;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (port_valid_q[p]) held[port_ctx[p]] = 1'b1;
    end
  end

  // EVENTS
  // Within one cycle a failure wins over the end of the job, and both win over an abort.
  assign barrier_ready_o = 1'b1;

  logic        [MAX_CONTEXTS-1:0]              end_now;
  hbv_status_e [MAX_CONTEXTS-1:0]              end_status;
  logic        [MAX_CONTEXTS-1:0]              advance;
  logic        [MAX_CONTEXTS-1:0]              abort_match;
  logic        [MAX_CONTEXTS-1:0][NumCmds-1:0] wait_left;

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

      barrier_hit = barrier_valid_i && barrier_i.ctx == CTX_W'(c) && running_q[c] &&
          wait_q[c][CmdRoutine];
      xmd_hit = xmd_done_valid_i && xmd_done_i.ctx == CTX_W'(c) && xmd_done_i.gen == gen_q[c];
      parse_hit = parse_done_valid_i && parse_done_i.ctx == CTX_W'(c) &&
          parse_done_i.gen == gen_q[c];
      out_hit = out_done_valid_i && out_done_i.ctx == CTX_W'(c) && out_done_i.gen == gen_q[c];
      page_hit = page_grant_valid_i && page_grant_i.ctx == CTX_W'(c) &&
          page_grant_i.gen == gen_q[c];
      dma_fail_hit = dma_fail_valid_i && dma_fail_i.ctx == CTX_W'(c) && dma_fail_i.gen == gen_q[c];
      parse_fail_hit = parse_fail_valid_i && parse_fail_i.ctx == CTX_W'(c) &&
          parse_fail_i.gen == gen_q[c];
      leg_fail_hit = leg_fail_valid_i && leg_fail_i.ctx == CTX_W'(c) && leg_fail_i.gen == gen_q[c];

      wait_left[c] = wait_q[c] & ~{page_hit, out_hit, parse_hit, xmd_hit, barrier_hit};
      row_done = running_q[c] && !fresh_q[c] && pending_q[c] == '0 && wait_left[c] == '0;
      abort_match[c] = abort_valid_i && running_q[c] && !no_return_q[c] &&
          tag_q[c] == abort_tag_i && !(row_done && phase[c].no_return);

      end_now[c] = running_q[c];
      advance[c] = 1'b0;
      if (barrier_hit && barrier_i.fail) begin
        end_status[c] = barrier_i.status;
      end else if (dma_fail_hit) begin
        end_status[c] = dma_fail_i.status;
      end else if (parse_fail_hit) begin
        end_status[c] = parse_fail_i.status;
      end else if (leg_fail_hit) begin
        end_status[c] = leg_fail_i.status;
      end else if (out_hit && wait_q[c][CmdOut] && out_done_i.err) begin
        end_status[c] = ST_BUS_ERROR;
      end else if (row_done && phase[c].last) begin
        end_status[c] = ST_OK;
      end else if (abort_match[c]) begin
        end_status[c] = ST_ABORTED;
      end else begin
        end_status[c] = ST_OK;
        end_now[c] = 1'b0;
        advance[c] = row_done;
      end
    end
  end

  // COMMIT ORDER
  logic [Slots-1:0] commit;
  logic [Slots-1:0] open;
  hbv_cpl_entry_t [Slots-1:0] entries;
  logic close;
  logic [SlotW-1:0] close_slot;

  assign commit = {reject, end_now};

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_entry
    assign entries[c] = '{ring_index: ring_index_q[c], status: status_q[c], tag: tag_q[c]};
  end
  assign entries[RejectSlot] = '{
          ring_index: stage_q.ring_index,
          status: stage_status_q,
          tag: stage_q.tag
      };

  hbv_jobs_order #(
      .Slots   (Slots),
      .CplDepth(CplDepth),
      .entry_t (hbv_cpl_entry_t),
      .cpl_t   (cpl_t)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (commit),
      .entries_i   (entries),
      .open_o      (open),
      .close_o     (close),
      .close_slot_o(close_slot),
      .cpl_valid_o (cpl_valid_o),
      .cpl_ready_i (cpl_ready_i),
      .cpl_o       (cpl_o)
  );

  assign stage_closed = close && close_slot == RejectSlot;

  // FLUSH
  logic [MAX_CONTEXTS-1:0] flush_request;
  logic                    flush_any;
  logic [       CTX_W-1:0] flush_pick;

  assign flush_request = flush_due_q & ~held;

  always_comb begin
    flush_pick = '0;
    for (int unsigned c = MAX_CONTEXTS; c > 0; c--) begin
      if (flush_request[c-1]) flush_pick = CTX_W'(c - 1);
    end
  end

  assign flush_any = |flush_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_o <= 1'b0;
      flush_ctx_o   <= '0;
    end else begin
      flush_valid_o <= flush_any;
      if (flush_any) flush_ctx_o <= flush_pick;
    end
  end

  // CONTEXT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      running_q <= '0;
      fresh_q <= '0;
      no_return_q <= '0;
      flush_due_q <= '0;
      gen_q <= '0;
      row_q <= '0;
      record_q <= '0;
      record_seen_q <= '0;
      pending_q <= '0;
      wait_q <= '0;
      settle_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        // row entry and progress
        if (fresh_q[c]) begin
          fresh_q[c]   <= 1'b0;
          pending_q[c] <= commands[c];
          wait_q[c]    <= commands[c];
        end else begin
          wait_q[c] <= wait_left[c];
          if (issue_grant && issue_ctx == CTX_W'(c)) pending_q[c] <= pending_q[c] & ~issue_command;
        end
        if (advance[c]) begin
          fresh_q[c] <= 1'b1;
          if (phase[c].no_return) no_return_q[c] <= 1'b1;
          if (phase[c].loop_end && record_q[c] + 1'b1 < count_q[c]) begin
            row_q[c]    <= phase[c].loop_start;
            record_q[c] <= record_q[c] + 1'b1;
          end else begin
            row_q[c] <= row_q[c] + 1'b1;
            if (phase[c].loop_end) record_q[c] <= '0;
          end
        end

        // message of the current record
        if (record_msg_valid_i && record_msg_i.ctx == CTX_W'(c) && record_msg_i.gen == gen_q[c] &&
            running_q[c]) begin
          record_seen_q[c] <= 1'b1;
        end
        if (issue_grant && issue_ctx == CTX_W'(c) && issue_command[CmdParse] &&
            phase[c].per_record) begin
          record_seen_q[c] <= 1'b0;
        end

        // commit
        if (end_now[c]) begin
          running_q[c]   <= 1'b0;
          flush_due_q[c] <= 1'b1;
          pending_q[c]   <= '0;
          wait_q[c]      <= '0;
        end

        // flush and drain
        if (flush_any && flush_pick == CTX_W'(c)) flush_due_q[c] <= 1'b0;
        if ((flush_any && flush_pick == CTX_W'(c)) || !idle_all[c]) begin
          settle_q[c] <= SettleW'(SettleCycles);
        end else if (settle_q[c] != '0) begin
          settle_q[c] <= settle_q[c] - 1'b1;
        end
        if (busy_q[c] && !running_q[c] && !flush_due_q[c] && !open[c] &&
            settle_q[c] == '0 && idle_all[c]) begin
          busy_q[c] <= 1'b0;
        end

        // admission
        if (admit && admit_ctx == CTX_W'(c)) begin
          busy_q[c] <= 1'b1;
          running_q[c] <= 1'b1;
          fresh_q[c] <= 1'b1;
          no_return_q[c] <= 1'b0;
          gen_q[c] <= gen_q[c] + 1'b1;
          row_q[c] <= '0;
          record_q[c] <= '0;
          record_seen_q[c] <= 1'b0;
          pending_q[c] <= '0;
          wait_q[c] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (end_now[c]) status_q[c] <= end_status[c];
      if (admit && admit_ctx == CTX_W'(c)) begin
        job_q[c] <= stage_q.job;
        affine_q[c] <= stage_q.kfmt_affine;
        count_q[c] <= stage_q.count[COUNT_W-1:0];
        tag_q[c] <= stage_q.tag;
        ring_index_q[c] <= stage_q.ring_index;
        msg_len_q[c] <= stage_q.msg_len;
        dst_slot_q[c] <= stage_q.dst_slot[DST_SLOT_W-1:0];
      end else if (record_msg_valid_i && record_msg_i.ctx == CTX_W'(c) &&
                   record_msg_i.gen == gen_q[c] && running_q[c]) begin
        msg_len_q[c] <= record_msg_i.msg_len;
        record_addr_q[c] <= record_msg_i.msg_addr;
      end
    end
  end

  // HOST OUTPUTS
  // A descriptor on offer counts as being validated, so an unlock or a DST commit in the
  // cycle it is taken is refused.
  assign jobs_busy_o = desc_valid_i || stage_valid_q || (|busy_q);
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_gen
    assign ctx_gen_o[c*GEN_W+:GEN_W] = gen_q[c];
  end
  assign log_code_o = LOG_ABORT_UNKNOWN_TAG;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_o <= 1'b0;
      log_info_o  <= '0;
    end else begin
      log_valid_o <= abort_valid_i && !(|abort_match) && !stage_abort;
      if (abort_valid_i) log_info_o <= 24'(abort_tag_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // descriptors taken and completions given, read by the testbench
  int unsigned descriptors_q;
  int unsigned completions_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      descriptors_q <= 0;
      completions_q <= 0;
    end else begin
      if (desc_valid_i && desc_ready_o) descriptors_q <= descriptors_q + 1;
      if (cpl_valid_o && cpl_ready_i) completions_q <= completions_q + 1;
    end
  end

  a_completions_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completions_q <= descriptors_q);
  a_completions_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !jobs_busy_o && !cpl_valid_o |-> completions_q == descriptors_q);

  a_admit_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> !busy_q[admit_ctx] && idle_all[admit_ctx] && 32'(admit_ctx) < NumCtx);
  a_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (end_now & open[MAX_CONTEXTS-1:0]) == '0);

  // A routine starts only for a running job whose row names that unit, and while no microcode
  // unit holds the context. Pool pages keep the pairing unit busy until the flush.
  logic [3:0][MAX_CONTEXTS-1:0] unit_idle;
  logic [MAX_CONTEXTS-1:0] pages_taken_q;

  assign unit_idle = {pair_idle_i | pages_taken_q, g1_idle_i, g2_idle_i, map_idle_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pages_taken_q <= '0;
    end else begin
      if (load && issue_command_q[CmdPages]) pages_taken_q[issue_ctx_q] <= 1'b1;
      if (admit) pages_taken_q[admit_ctx] <= 1'b0;
    end
  end

  for (genvar u = 0; u < 4; u++) begin : g_owner
    a_start_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load && int'(issue_port_q) == u |->
        busy_q[issue_ctx_q] && issue_command_q[CmdRoutine] && unit_idle[0][issue_ctx_q] &&
        unit_idle[1][issue_ctx_q] && unit_idle[2][issue_ctx_q] && unit_idle[3][issue_ctx_q]);
  end

  // The message of a record is reported before its parse command completes.
  a_record_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CmdXmd] && issue_phase_q.per_record |-> record_seen_q[issue_ctx_q]);

  a_unit_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> (Cfg.has_g1 || issue_port_q != PortW'(PortG1)) &&
               (Cfg.has_pairing || !(issue_port_q inside {PortW'(PortPair), PortW'(PortPages)})));

  a_flush_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_o |-> !running_q[flush_ctx_o]);
  a_barrier_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_valid_i && running_q[barrier_i.ctx] |-> wait_q[barrier_i.ctx][CmdRoutine]);

  // outputs hold until taken
  property p_stable(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_map_stable :
  assert property (p_stable(map_start_valid_o, map_start_ready_i, map_start_o));
  a_g2_stable :
  assert property (p_stable(g2_start_valid_o, g2_start_ready_i, g2_start_o));
  a_g1_stable :
  assert property (p_stable(g1_start_valid_o, g1_start_ready_i, g1_start_o));
  a_pair_stable :
  assert property (p_stable(pair_start_valid_o, pair_start_ready_i, pair_start_o));
  a_xmd_stable :
  assert property (p_stable(xmd_start_valid_o, xmd_start_ready_i, xmd_start_o));
  a_parse_stable :
  assert property (p_stable(parse_cmd_valid_o, parse_cmd_ready_i, parse_cmd_o));
  a_out_stable :
  assert property (p_stable(out_valid_o, out_ready_i, out_o));
  a_page_stable :
  assert property (p_stable(page_req_valid_o, page_req_ready_i, page_req_o));
  a_cpl_stable :
  assert property (p_stable(cpl_valid_o, cpl_ready_i, cpl_o));
`endif

endmodule
