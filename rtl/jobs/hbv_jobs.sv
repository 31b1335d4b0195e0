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
    parameter type record_msg_t = hbv_record_t,
    parameter type scalar_req_t = hbv_scalar_req_t,
    parameter type scalar_rsp_t = hbv_scalar_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Descriptors, completions and host controls
    input  logic                    head_valid_i,
    input  logic                    desc_valid_i,
    output logic                    desc_ready_o,
    input  logic                    desc_drop_i,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved descriptor bytes
    input  desc_t                   desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [ RING_IDX_W-1:0] desc_index_i,
    output logic                    cpl_valid_o,
    input  logic                    cpl_ready_i,
    output cpl_t                    cpl_o,
    input  logic                    abort_valid_i,
    input  logic  [      TAG_W-1:0] abort_tag_i,
    output logic                    jobs_busy_o,
    output logic                    stage_busy_o,     // admission holds a descriptor
    output logic                    head_rejected_o,
    input  logic                    const_locked_i,
    input  logic  [CONST_PARTS-1:0] const_complete_i,
    input  logic  [  DST_SLOTS-1:0] dst_valid_i,
    output logic                    log_valid_o,
    output logic  [            7:0] log_code_o,
    output logic  [           23:0] log_info_o,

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

    // Scalars of batch verification
    output logic        scalar_req_valid_o,
    input  logic        scalar_req_ready_i,
    output scalar_req_t scalar_req_o,
    input  logic        scalar_rsp_valid_i,
    input  scalar_rsp_t scalar_rsp_i,
    input  logic        drbg_instantiated_i,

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

  // CONSTANTS
  localparam int unsigned NumCtx = Cfg.num_contexts;
  localparam int unsigned Slots = MAX_CONTEXTS + 1;  // contexts, then the rejected descriptor
  localparam int unsigned SlotW = $clog2(Slots);
  localparam logic [SlotW-1:0] RejectSlot = SlotW'(MAX_CONTEXTS);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
  localparam int unsigned CplDepth = 2;

  // CONTEXT STATE
  logic        [MAX_CONTEXTS-1:0]                 busy_q;  // admitted and not yet drained
  logic        [MAX_CONTEXTS-1:0]                 running_q;  // admitted and not yet committed
  logic        [MAX_CONTEXTS-1:0]                 fresh_q;  // row entered, commands not yet loaded
  logic        [MAX_CONTEXTS-1:0]                 no_return_q;
  logic        [MAX_CONTEXTS-1:0]                 flush_due_q;
  logic        [MAX_CONTEXTS-1:0][     GEN_W-1:0] gen_q;
  logic        [MAX_CONTEXTS-1:0][ JOB_ROW_W-1:0] row_q;
  logic        [MAX_CONTEXTS-1:0][  NUM_CMDS-1:0] pending_q;
  logic        [MAX_CONTEXTS-1:0][  NUM_CMDS-1:0] wait_q;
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
  logic        [MAX_CONTEXTS-1:0][  NUM_CMDS-1:0] commands;
  logic        [MAX_CONTEXTS-1:0]                 idle_all;
  logic        [MAX_CONTEXTS-1:0]                 free;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_context
    assign phase[c] = hbv_job_phase(job_q[c], row_q[c], Cfg.has_g1);
    assign commands[c] = {
      phase[c].scalar,
      phase[c].pages && hbv_pages_for(count_q[c]) != '0,
      phase[c].out,
      phase[c].parse,
      phase[c].xmd,
      phase[c].routine
    };
    assign idle_all[c] = sched_idle_i[c] && orf_idle_i[c] && fmul_idle_i[c] && dma_idle_i[c] &&
        parse_idle_i[c] && xmd_idle_i[c] && map_idle_i[c] && g2_idle_i[c] && g1_idle_i[c] &&
        pair_idle_i[c];
    assign free[c] = (c < NumCtx) && !busy_q[c] && idle_all[c];
  end

  // ADMISSION
  logic                        stage_valid_q;
  logic                        stage_pending;
  /* verilator lint_off UNUSEDSIGNAL */  // the validation bits stay in the stage
  hbv_job_stage_t              stage_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hbv_job_params_t             stage_params_q;
  hbv_status_e                 stage_status_q;
  logic                        stage_abort;
  logic                        stage_closed;
  logic                        admit;
  logic            [CTX_W-1:0] admit_ctx;
  logic                        reject;

  hbv_jobs_admit #(
      .Cfg   (Cfg),
      .desc_t(desc_t)
  ) u_admit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_valid_i       (head_valid_i),
      .desc_valid_i       (desc_valid_i),
      .desc_ready_o       (desc_ready_o),
      .desc_drop_i        (desc_drop_i),
      .desc_i             (desc_i),
      .desc_index_i       (desc_index_i),
      .abort_valid_i      (abort_valid_i),
      .abort_tag_i        (abort_tag_i),
      .const_locked_i     (const_locked_i),
      .const_complete_i   (const_complete_i),
      .dst_valid_i        (dst_valid_i),
      .drbg_instantiated_i(drbg_instantiated_i),
      .free_i             (free),
      .closed_i           (stage_closed),
      .stage_valid_o      (stage_valid_q),
      .stage_pending_o    (stage_pending),
      .head_rejected_o    (head_rejected_o),
      .stage_o            (stage_q),
      .stage_params_o     (stage_params_q),
      .stage_status_o     (stage_status_q),
      .stage_abort_o      (stage_abort),
      .admit_o            (admit),
      .admit_ctx_o        (admit_ctx),
      .reject_o           (reject),
      .budget_valid_o     (budget_valid_o),
      .budget_ctx_o       (budget_ctx_o),
      .budget_bytes_o     (budget_bytes_o)
  );

  // COMMAND ISSUE
  // One command per cycle is chosen among the contexts, its descriptor fields are read in the
  // next cycle, and the command is placed in the output register of its port.
  logic       [   JOB_PORTS-1:0]               port_valid_q;
  logic       [   JOB_PORTS-1:0][   CTX_W-1:0] port_ctx;
  logic       [   JOB_PORTS-1:0]               port_free;
  logic       [MAX_CONTEXTS-1:0][NUM_CMDS-1:0] issuable;
  logic       [MAX_CONTEXTS-1:0]               issue_request;
  logic                                        issue_grant;
  logic       [       CTX_W-1:0]               issue_ctx;
  logic                                        issue_any;
  logic       [    NUM_CMDS-1:0]               issue_command;
  logic       [  JOB_PORT_W-1:0]               issue_port;
  logic                                        issue_valid_q;
  logic       [       CTX_W-1:0]               issue_ctx_q;
  logic       [    NUM_CMDS-1:0]               issue_command_q;
  logic       [  JOB_PORT_W-1:0]               issue_port_q;
  hbv_phase_t                                  issue_phase_q;
  logic                                        load;

  for (genvar p = 0; p < JOB_PORTS; p++) begin : g_port
    assign port_free[p] = !port_valid_q[p] && !(issue_valid_q && int'(issue_port_q) == p);
  end

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_issuable
    assign issuable[c] = pending_q[c] & {
      port_free[JOB_PORT_SCALAR],
      port_free[JOB_PORT_PAGES],
      port_free[JOB_PORT_OUT],
      port_free[JOB_PORT_PARSE],
      port_free[JOB_PORT_XMD],
      port_free[JOB_PORT_W'(phase[c].unit)]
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
    for (int unsigned k = NUM_CMDS; k > 0; k--) begin
      if (issuable[issue_ctx][k-1]) issue_command = NUM_CMDS'(1'b1) << (k - 1);
    end
    case (1'b1)
      issue_command[CMD_XMD]: issue_port = JOB_PORT_W'(JOB_PORT_XMD);
      issue_command[CMD_PARSE]: issue_port = JOB_PORT_W'(JOB_PORT_PARSE);
      issue_command[CMD_OUT]: issue_port = JOB_PORT_W'(JOB_PORT_OUT);
      issue_command[CMD_PAGES]: issue_port = JOB_PORT_W'(JOB_PORT_PAGES);
      issue_command[CMD_SCALAR]: issue_port = JOB_PORT_W'(JOB_PORT_SCALAR);
      default: issue_port = JOB_PORT_W'(phase[issue_ctx].unit);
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
  hbv_jobs_output #(
      .start_t     (start_t),
      .xmd_start_t (xmd_start_t),
      .parse_cmd_t (parse_cmd_t),
      .out_req_t   (out_req_t),
      .page_req_t  (page_req_t),
      .scalar_req_t(scalar_req_t)
  ) u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .admit_i           (admit),
      .admit_ctx_i       (admit_ctx),
      .admit_params_i    (stage_params_q),
      .read_i            (issue_grant),
      .read_ctx_i        (issue_ctx),
      .load_i            (load),
      .load_ctx_i        (issue_ctx_q),
      .load_port_i       (issue_port_q),
      .load_phase_i      (issue_phase_q),
      .gen_i             (gen_q[issue_ctx_q]),
      .count_i           (count_q[issue_ctx_q]),
      .record_i          (record_q[issue_ctx_q]),
      .record_addr_i     (record_addr_q[issue_ctx_q]),
      .affine_i          (affine_q[issue_ctx_q]),
      .msg_len_i         (msg_len_q[issue_ctx_q]),
      .dst_slot_i        (dst_slot_q[issue_ctx_q]),
      .port_valid_o      (port_valid_q),
      .port_ctx_o        (port_ctx),
      .map_start_valid_o (map_start_valid_o),
      .map_start_ready_i (map_start_ready_i),
      .map_start_o       (map_start_o),
      .g2_start_valid_o  (g2_start_valid_o),
      .g2_start_ready_i  (g2_start_ready_i),
      .g2_start_o        (g2_start_o),
      .g1_start_valid_o  (g1_start_valid_o),
      .g1_start_ready_i  (g1_start_ready_i),
      .g1_start_o        (g1_start_o),
      .pair_start_valid_o(pair_start_valid_o),
      .pair_start_ready_i(pair_start_ready_i),
      .pair_start_o      (pair_start_o),
      .xmd_start_valid_o (xmd_start_valid_o),
      .xmd_start_ready_i (xmd_start_ready_i),
      .xmd_start_o       (xmd_start_o),
      .parse_cmd_valid_o (parse_cmd_valid_o),
      .parse_cmd_ready_i (parse_cmd_ready_i),
      .parse_cmd_o       (parse_cmd_o),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_o             (out_o),
      .page_req_valid_o  (page_req_valid_o),
      .page_req_ready_i  (page_req_ready_i),
      .page_req_o        (page_req_o),
      .scalar_req_valid_o(scalar_req_valid_o),
      .scalar_req_ready_i(scalar_req_ready_i),
      .scalar_req_o      (scalar_req_o)
  );

  assign load = issue_valid_q && running_q[issue_ctx_q];


  // A context is held from flush while a command of it waits in the issue pipeline.
  logic [MAX_CONTEXTS-1:0] held;

  always_comb begin
    held = '0;
    if (issue_valid_q) held[issue_ctx_q] = 1'b1;
    for (int unsigned p = 0; p < JOB_PORTS; p++) begin
      if (port_valid_q[p]) held[port_ctx[p]] = 1'b1;
    end
  end

  // EVENTS
  // A scalar command is complete once the DRBG has taken its request.
  logic scalar_taken;

  assign barrier_ready_o = 1'b1;
  assign scalar_taken = scalar_req_valid_o && scalar_req_ready_i;

  logic        [MAX_CONTEXTS-1:0]               end_now;
  hbv_status_e [MAX_CONTEXTS-1:0]               end_status;
  logic        [MAX_CONTEXTS-1:0]               advance;
  logic        [MAX_CONTEXTS-1:0]               abort_match;
  logic        [MAX_CONTEXTS-1:0][NUM_CMDS-1:0] wait_left;

  hbv_jobs_events #(
      .barrier_t   (barrier_t),
      .fail_t      (fail_t),
      .done_t      (done_t),
      .out_done_t  (out_done_t),
      .scalar_req_t(scalar_req_t),
      .scalar_rsp_t(scalar_rsp_t)
  ) u_events (
      .barrier_valid_i   (barrier_valid_i),
      .barrier_i         (barrier_i),
      .xmd_done_valid_i  (xmd_done_valid_i),
      .xmd_done_i        (xmd_done_i),
      .parse_done_valid_i(parse_done_valid_i),
      .parse_done_i      (parse_done_i),
      .out_done_valid_i  (out_done_valid_i),
      .out_done_i        (out_done_i),
      .page_grant_valid_i(page_grant_valid_i),
      .page_grant_i      (page_grant_i),
      .dma_fail_valid_i  (dma_fail_valid_i),
      .dma_fail_i        (dma_fail_i),
      .parse_fail_valid_i(parse_fail_valid_i),
      .parse_fail_i      (parse_fail_i),
      .leg_fail_valid_i  (leg_fail_valid_i),
      .leg_fail_i        (leg_fail_i),
      .scalar_taken_i    (scalar_taken),
      .scalar_taken_req_i(scalar_req_o),
      .scalar_rsp_valid_i(scalar_rsp_valid_i),
      .scalar_rsp_i      (scalar_rsp_i),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .running_i         (running_q),
      .fresh_i           (fresh_q),
      .no_return_i       (no_return_q),
      .pending_i         (pending_q),
      .wait_i            (wait_q),
      .gen_i             (gen_q),
      .tag_i             (tag_q),
      .phase_i           (phase),
      .end_now_o         (end_now),
      .end_status_o      (end_status),
      .advance_o         (advance),
      .abort_match_o     (abort_match),
      .wait_left_o       (wait_left)
  );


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
        if (issue_grant && issue_ctx == CTX_W'(c) && issue_command[CMD_PARSE] &&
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

  // Contexts past the build's count are never admitted. Their fields are held at zero, so that a
  // build with fewer contexts has no register that is read but never written.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (end_now[c]) status_q[c] <= end_status[c];
      if (c >= NumCtx) begin
        status_q[c] <= ST_OK;
        job_q[c] <= hbv_job_e'('0);
        affine_q[c] <= 1'b0;
        count_q[c] <= '0;
        tag_q[c] <= '0;
        ring_index_q[c] <= '0;
        msg_len_q[c] <= '0;
        record_addr_q[c] <= '0;
        dst_slot_q[c] <= '0;
      end else if (admit && admit_ctx == CTX_W'(c)) begin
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
  // A descriptor or first beat on offer counts as being validated, so an unlock or a DST commit
  // in the cycle it is taken is refused. A rejected head whose completion is queued no longer
  // counts while the rest of its entry is read.
  assign jobs_busy_o  = head_valid_i || desc_valid_i || stage_pending || (|busy_q);
  assign stage_busy_o = stage_valid_q;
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
  // descriptors taken and completions given, read by the testbench. A head dropped for a read
  // error is fetched again, so it is not counted.
  int unsigned descriptors_q;
  int unsigned completions_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      descriptors_q <= 0;
      completions_q <= 0;
    end else begin
      if (head_valid_i) descriptors_q <= descriptors_q + 1;
      else if (u_admit.discard) descriptors_q <= descriptors_q - 1;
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
      if (load && issue_command_q[CMD_PAGES]) pages_taken_q[issue_ctx_q] <= 1'b1;
      if (admit) pages_taken_q[admit_ctx] <= 1'b0;
    end
  end

  for (genvar u = 0; u < 4; u++) begin : g_owner
    a_start_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load && int'(issue_port_q) == u |->
        busy_q[issue_ctx_q] && issue_command_q[CMD_ROUTINE] && unit_idle[0][issue_ctx_q] &&
        unit_idle[1][issue_ctx_q] && unit_idle[2][issue_ctx_q] && unit_idle[3][issue_ctx_q]);
  end

  // The message of a record is reported before its parse command completes.
  a_record_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_XMD] && issue_phase_q.per_record |-> record_seen_q[issue_ctx_q]);

  a_unit_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> (Cfg.has_g1 || issue_port_q != JOB_PORT_W'(JOB_PORT_G1)) &&
               (Cfg.has_pairing ||
                !(issue_port_q inside {JOB_PORT_W'(JOB_PORT_PAIR), JOB_PORT_W'(JOB_PORT_PAGES)})) &&
               (hbv_has_batch(
      Cfg
  ) || issue_port_q != JOB_PORT_W'(JOB_PORT_SCALAR)));

  // Without G1 the key routines of trusted keys run on the G2 unit. Every row with a routine
  // writes its parse to the load buffer, because a screen reads its keys there.
  a_key_routine_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_ROUTINE] &&
      issue_phase_q.routine_id inside {RT_G1_SCREEN, RT_G1_PAIR_KEY} |->
      (Cfg.has_g1 ? issue_port_q == JOB_PORT_W'(JOB_PORT_G1) :
                    issue_port_q == JOB_PORT_W'(JOB_PORT_G2) && affine_q[issue_ctx_q]));
  a_screen_pass_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_PARSE] && issue_phase_q.routine |=>
      parse_cmd_valid_o && parse_cmd_o.pass2);

  // SCALAR REQUESTS
  // A request is outstanding from the DRBG's take until its answer or the flush of its context.
  logic [MAX_CONTEXTS-1:0] scalar_out_q;
  logic [MAX_CONTEXTS-1:0][GEN_W-1:0] scalar_gen_q;
  logic scalar_answer_live;

  assign scalar_answer_live = scalar_rsp_valid_i && scalar_out_q[scalar_rsp_i.ctx] &&
      scalar_gen_q[scalar_rsp_i.ctx] == scalar_rsp_i.gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_out_q <= '0;
      scalar_gen_q <= '0;
    end else begin
      if (scalar_answer_live) scalar_out_q[scalar_rsp_i.ctx] <= 1'b0;
      if (flush_valid_o) scalar_out_q[flush_ctx_o] <= 1'b0;
      if (scalar_taken) begin
        scalar_out_q[scalar_req_o.ctx] <= 1'b1;
        scalar_gen_q[scalar_req_o.ctx] <= scalar_req_o.gen;
      end
    end
  end

  a_scalar_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_taken |-> !scalar_out_q[scalar_req_o.ctx]);
  a_scalar_batch_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_req_valid_o |-> busy_q[scalar_req_o.ctx] && job_q[scalar_req_o.ctx] == JOB_VERIFY_BATCH &&
                             scalar_req_o.gen == gen_q[scalar_req_o.ctx]);
  a_scalar_issue_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_SCALAR] |->
      running_q[issue_ctx_q] && job_q[issue_ctx_q] == JOB_VERIFY_BATCH && issue_phase_q.scalar);
  a_scalar_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_rsp_valid_i && running_q[scalar_rsp_i.ctx] &&
      scalar_rsp_i.gen == gen_q[scalar_rsp_i.ctx] |-> scalar_answer_live);
  a_scalar_flushed_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_o |-> !(scalar_req_valid_o && scalar_req_o.ctx == flush_ctx_o));

  a_flush_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_o |-> !running_q[flush_ctx_o]);

  // A job that writes a result commits OK only with the last write response of that result.
  logic [MAX_CONTEXTS-1:0] writes_result;
  logic [MAX_CONTEXTS-1:0] hash_g1;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_result
    assign writes_result[c] = hbv_job_writes_result(job_q[c]);
    assign hash_g1[c] = job_q[c] == JOB_HASH_G1;

    a_result_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_now[c] && end_status[c] == ST_OK && writes_result[c] |->
        out_done_valid_i && int'(out_done_i.ctx) == c && out_done_i.gen == gen_q[c] &&
        !out_done_i.err && wait_q[c][CMD_OUT]);
  end

  a_result_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_OUT] |->
      writes_result[issue_ctx_q] && no_return_q[issue_ctx_q] &&
      issue_phase_q.hash_g1 == hash_g1[issue_ctx_q]);
  a_xmd_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && issue_command_q[CMD_XMD] |-> issue_phase_q.hash_g1 == hash_g1[issue_ctx_q]);

  a_barrier_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_valid_i && running_q[barrier_i.ctx] |-> wait_q[barrier_i.ctx][CMD_ROUTINE]);

  // outputs hold until taken
  property p_stable(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_cpl_stable :
  assert property (p_stable(cpl_valid_o, cpl_ready_i, cpl_o));
`endif

endmodule
