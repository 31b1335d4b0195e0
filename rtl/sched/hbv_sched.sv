// Field-engine scheduler: per-context macro-operation queues, scoreboard and lane issue.
module hbv_sched
  import hbv_pkg::*;
  import hbv_sched_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT,
    parameter bit WriteThrough = 1'b1,  // operand store returns the new word on a write
    parameter int unsigned AgeLimit = 8,  // passed-over cycles before a requester wins first
    parameter int unsigned HoldLimit = 16,  // linear head waits before it claims its banks
    parameter int unsigned MulLat = MUL_LAT,
    parameter int unsigned LinLat = LIN_LAT,
    parameter type mop_push_t = hbv_mop_push_t,
    parameter type mul_issue_t = hbv_mul_issue_t,
    parameter type lin_issue_t = hbv_lin_issue_t,
    parameter type leg_issue_t = hbv_leg_issue_t,
    parameter type wb_t = hbv_wb_t,
    parameter type leg_rsp_t = hbv_leg_rsp_t,
    parameter type barrier_t = hbv_barrier_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // macro-operation pushes
    input  logic                                    map_mop_valid_i,
    input  mop_push_t                               map_mop_i,
    input  logic                                    g2_mop_valid_i,
    input  mop_push_t                               g2_mop_i,
    input  logic                                    g1_mop_valid_i,
    input  mop_push_t                               g1_mop_i,
    input  logic                                    pair_mop_valid_i,
    input  mop_push_t                               pair_mop_i,
    output logic       [          MAX_CONTEXTS-1:0] mop_space_o,
    // lane issue
    output logic                                    mul_issue_valid_o,
    output mul_issue_t                              mul_issue_o,
    output logic                                    lin_issue_valid_o,
    output lin_issue_t                              lin_issue_o,
    output logic                                    leg_issue_valid_o,
    input  logic                                    leg_ready_i,
    output leg_issue_t                              leg_issue_o,
    // write-back and Legendre results
    // The data of a write-back goes to the operand store, and only its address and flag count here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    mul_wb_valid_i,
    input  wb_t                                     mul_wb_i,
    input  logic                                    lin_wb_valid_i,
    input  wb_t                                     lin_wb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    leg_rsp_valid_i,
    // A non-residue is reported to the job table by the lane, so only the retire counts here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  leg_rsp_t                                leg_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // operand store and job table
    input  logic       [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_i,
    input  logic       [    MAX_CONTEXTS*GEN_W-1:0] ctx_gen_i,
    // flags
    output logic       [MAX_CONTEXTS*NUM_FLAGS-1:0] flags_o,
    output logic       [          MAX_CONTEXTS-1:0] flag_busy_o,
    // barriers
    output logic                                    barrier_valid_o,
    input  logic                                    barrier_ready_i,
    output barrier_t                                barrier_o,
    // flush
    input  logic                                    flush_valid_i,
    input  logic       [                 CTX_W-1:0] flush_ctx_i,
    output logic       [          MAX_CONTEXTS-1:0] idle_o,
    // performance counters
    output logic                                    perf_mul_issue_o,
    output logic                                    perf_lin_issue_o
);

  localparam int unsigned NumCtx = Cfg.num_contexts;
  localparam int unsigned CountW = $clog2(MOP_QUEUE_DEPTH + 1);
  localparam int unsigned MulWbLat = ORF_RD_LAT + MulLat + XPORT_WR;  // issue to bank write
  localparam int unsigned LinWbLat = ORF_RD_LAT + LinLat + XPORT_WR;
  localparam int unsigned MulPendDepth = MulWbLat + 1;
  localparam int unsigned LinPendDepth = LinWbLat + 1;
  localparam int unsigned ResvBase = LinWbLat + 2;  // first linear write, from now
  localparam int unsigned ResvWindow = 4;
  localparam int unsigned LegCountW = 8;
  // Write-backs this many cycles ahead count as landed for an operation granted next cycle,
  // whose read reaches the macros XPORT_RD_ADDR cycles after its issue. The lane requests also
  // take the write-backs of the ORF_FWD cycles after that read from the lane outputs, which the
  // Legendre operand and the pair store do not. Without write-through there is no forward,
  // because the write-back of the read's own cycle would be missed.
  localparam int unsigned MacroBypassCycles = (WriteThrough ? 3 : 2) + XPORT_RD_ADDR;
  localparam int unsigned BypassCycles = MacroBypassCycles + (WriteThrough ? ORF_FWD : 0);
  // A busy bit clears this many cycles before its write-back lands, which is as early as the
  // first read that could still miss it. A new writer of the register may then be granted as
  // soon as before the transport registers, and its own write lands long after the old one.
  localparam int unsigned ClearAhead = XPORT_RD_ADDR + (WriteThrough ? ORF_FWD : 0);
  localparam int unsigned InflightW = 2;

  // Longest lane occupancy of one macro-operation (Fp2 multiply with two read conflicts).
  localparam int unsigned MulMaxCycles = 5;
  localparam int unsigned LinMaxCycles = 4;

  // Wait bounds in cycles. A context that requests a lane without a break is granted within
  // its lane's bound, and a linear head whose operands are ready issues within LinHoldBound
  // even while multiply write-backs keep its bank taken.
  localparam int unsigned MulWaitBound = AgeLimit + NumCtx * MulMaxCycles;
  localparam int unsigned LinWaitBound = AgeLimit + NumCtx * LinMaxCycles;
  localparam int unsigned LinHoldBound = HoldLimit + MulMaxCycles + MulLat - LinLat + 1 +
      LinWaitBound;

  // The lane requests forward any write of a register in the ORF_FWD cycles after their read.
  // A younger operation of the context can be granted on the other lane in the cycle after an
  // older one, so its first write lands 2 + LinWbLat or 2 + MulWbLat cycles after the older
  // grant at the earliest. That must come after the older operation's last read and its forward
  // window. The last slot that reads registers is the second, sent 3 cycles after the grant when
  // the first one splits its read, and its source b reaches the macros a cycle after source a.
  localparam int unsigned LastReadCycles = 3 + XPORT_RD_ADDR + 1;  // grant to the last read
  localparam int unsigned FirstWriteCycles = 2 + ((LinWbLat < MulWbLat) ? LinWbLat : MulWbLat);

  if (LastReadCycles + ORF_FWD >= FirstWriteCycles) begin : g_forward_order_check
    $error("a younger write could reach the forward window of an older read");
  end

  // The bank reservation window looks up multiply write-backs as far as ResvBase + ResvWindow - 1
  // cycles ahead, which the multiply write-back table must still hold.
  localparam int unsigned MulLatMargin = ResvBase + ResvWindow - 1 - LinWbLat;
  if (ResvBase + ResvWindow > MulPendDepth) begin : g_lane_latency_check
    $error(
        "multiply lane of %0d cycles is shorter than the linear lane of %0d + %0d cycles",
        MulLat,
        LinLat,
        MulLatMargin
    );
  end

  typedef struct packed {
    logic             wr;
    logic             store;
    logic             flag_wr;
    logic [CTX_W-1:0] ctx;
    logic [REG_W-1:0] dst;
  } pend_t;

  // PER-CONTEXT STATE
  logic [MAX_CONTEXTS-1:0] flush_hot;
  logic [MAX_CONTEXTS-1:0] ctx_enabled;
  logic [MAX_CONTEXTS-1:0] push;
  hbv_mop_t [MAX_CONTEXTS-1:0] push_data;
  logic [MAX_CONTEXTS-1:0] pop;
  hbv_mop_t [MAX_CONTEXTS-1:0] head;
  hbv_mop_t [MAX_CONTEXTS-1:0] next;
  logic [MAX_CONTEXTS-1:0] head_valid;
  logic [MAX_CONTEXTS-1:0] next_valid;
  logic [MAX_CONTEXTS-1:0][CountW-1:0] count_next;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] busy_q;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] busy_d;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] src_release;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] leg_release;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] dst_release;
  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] head_dst_mask;
  logic [MAX_CONTEXTS-1:0][NUM_BANKS-1:0] head_banks;
  logic [MAX_CONTEXTS-1:0][1:0] head_flag_writes;
  logic [MAX_CONTEXTS-1:0][NUM_FLAGS-1:0] flags_q;
  logic [MAX_CONTEXTS-1:0][NUM_FLAGS-1:0][InflightW-1:0] inflight_q;
  logic [MAX_CONTEXTS-1:0][NUM_FLAGS-1:0][InflightW-1:0] inflight_d;
  logic [MAX_CONTEXTS-1:0][NUM_FLAGS-1:0] flag_pending;
  logic [MAX_CONTEXTS-1:0][CountW-1:0] queued_flags_q;
  logic [MAX_CONTEXTS-1:0][CountW-1:0] queued_flags_d;
  logic [MAX_CONTEXTS-1:0][LB_SLOTS-1:0] consumed_q;
  logic [MAX_CONTEXTS-1:0][LegCountW-1:0] leg_count_q;
  logic [MAX_CONTEXTS-1:0][LegCountW-1:0] leg_count_d;
  logic [MAX_CONTEXTS-1:0] store_pending;
  logic [MAX_CONTEXTS-1:0] landing_soon;
  logic [MAX_CONTEXTS-1:0] store_any;
  logic [MAX_CONTEXTS-1:0] quiet;
  logic [MAX_CONTEXTS-1:0] ready_mul_d;
  logic [MAX_CONTEXTS-1:0] ready_lin_d;
  logic [MAX_CONTEXTS-1:0] depend_lin_d;
  logic [MAX_CONTEXTS-1:0] ready_leg_d;
  logic [MAX_CONTEXTS-1:0] ready_barrier_d;
  logic [MAX_CONTEXTS-1:0] ready_mul_q;
  logic [MAX_CONTEXTS-1:0] ready_lin_q;
  logic [MAX_CONTEXTS-1:0] depend_lin_q;
  logic [MAX_CONTEXTS-1:0] ready_leg_q;
  logic [MAX_CONTEXTS-1:0] ready_barrier_q;
  logic [MAX_CONTEXTS-1:0] mop_space_q;
  logic [MAX_CONTEXTS-1:0] flag_busy_q;
  logic [MAX_CONTEXTS-1:0] idle_q;

  // LANE STATE
  logic [MAX_CONTEXTS-1:0] grant_mul;
  logic [MAX_CONTEXTS-1:0] grant_lin;
  logic [MAX_CONTEXTS-1:0] leg_take;
  logic [MAX_CONTEXTS-1:0] leg_sent;
  logic [MAX_CONTEXTS-1:0] barrier_take;
  logic [MAX_CONTEXTS-1:0] leg_held;
  logic [MAX_CONTEXTS-1:0] barrier_held;
  logic [MAX_CONTEXTS-1:0] mul_seq_hot;
  logic [MAX_CONTEXTS-1:0] lin_seq_hot;
  logic mul_active;
  logic lin_active;
  logic [CTX_W-1:0] mul_ctx;
  logic [CTX_W-1:0] lin_ctx;
  // Each lane uses only the fields of an operation and a slot that its issue carries.
  /* verilator lint_off UNUSEDSIGNAL */
  logic mul_emit;
  logic lin_emit;
  hbv_sched_slot_t mul_issue_slot;
  hbv_sched_slot_t lin_issue_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  pend_t [MulPendDepth-1:0] mul_pend;
  pend_t mul_pend_entry;
  pend_t lin_pend_entry;
  pend_t [LinPendDepth-1:0] lin_pend;
  logic [NUM_BANKS-1:0] claim_q;
  logic [NUM_BANKS-1:0][ResvWindow-1:0] resv;
  logic lin_seq_store;

  logic [MAX_CONTEXTS-1:0][NUM_REGS-1:0] clearing;  // busy bits that clear in this cycle

  always_comb begin
    clearing = '0;
    if (mul_pend[ClearAhead].wr) clearing[mul_pend[ClearAhead].ctx][mul_pend[ClearAhead].dst] = 1'b1;
    if (lin_pend[ClearAhead].wr) clearing[lin_pend[ClearAhead].ctx][lin_pend[ClearAhead].dst] = 1'b1;
  end

  // PUSH PORTS
  assign flush_hot = ctx_decode(flush_ctx_i, flush_valid_i);

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_push
    logic [3:0] hit;
    assign ctx_enabled[c] = (c < NumCtx);
    assign hit = {
      pair_mop_valid_i && pair_mop_i.ctx == CTX_W'(unsigned'(c)),
      g1_mop_valid_i && g1_mop_i.ctx == CTX_W'(unsigned'(c)),
      g2_mop_valid_i && g2_mop_i.ctx == CTX_W'(unsigned'(c)),
      map_mop_valid_i && map_mop_i.ctx == CTX_W'(unsigned'(c))
    };
    assign push[c] = (hit != '0) && ctx_enabled[c] && !flush_hot[c];
    assign push_data[c] = (hit[0] ? map_mop_i.mop : '0) | (hit[1] ? g2_mop_i.mop : '0) |
        (hit[2] ? g1_mop_i.mop : '0) | (hit[3] ? pair_mop_i.mop : '0);
  end

  // QUEUES
  assign pop = grant_mul | grant_lin | leg_take | barrier_take;

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_queue
    hbv_sched_queue #(
        .entry_t(hbv_mop_t),
        .Depth  (MOP_QUEUE_DEPTH)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_hot[c]),
        .push_i      (push[c]),
        .push_data_i (push_data[c]),
        .pop_i       (pop[c]),
        .head_o      (head[c]),
        .next_o      (next[c]),
        .head_valid_o(head_valid[c]),
        .next_valid_o(next_valid[c]),
        .count_next_o(count_next[c])
    );
  end

  // WRITE-BACK PREDICTION
  // Write-backs due within BypassCycles release their registers as sources early, because an
  // operation granted in the next cycle reads its operands a cycle after that. A destination
  // is released only by a write-back whose busy bit clears by the grant, because a later clear
  // would hit the busy bit that the new operation sets. Entries below ClearAhead have cleared
  // their busy bit already, so a busy bit set beside one belongs to a later writer and must
  // not be released by it.
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_written
    logic [NUM_REGS-1:0] src_mask;
    logic [NUM_REGS-1:0] leg_mask;
    logic [NUM_REGS-1:0] dst_mask;
    always_comb begin
      src_mask = '0;
      leg_mask = '0;
      dst_mask = '0;
      for (int unsigned k = ClearAhead; k < BypassCycles; k++) begin
        if (mul_pend[k].wr && mul_pend[k].ctx == CTX_W'(unsigned'(c))) begin
          src_mask |= reg_onehot(mul_pend[k].dst);
          if (k < MacroBypassCycles) leg_mask |= reg_onehot(mul_pend[k].dst);
          if (k < 2 + ClearAhead) dst_mask |= reg_onehot(mul_pend[k].dst);
        end
        if (lin_pend[k].wr && lin_pend[k].ctx == CTX_W'(unsigned'(c))) begin
          src_mask |= reg_onehot(lin_pend[k].dst);
          if (k < MacroBypassCycles) leg_mask |= reg_onehot(lin_pend[k].dst);
          if (k < 2 + ClearAhead) dst_mask |= reg_onehot(lin_pend[k].dst);
        end
      end
    end
    assign src_release[c] = src_mask;
    assign leg_release[c] = leg_mask;
    assign dst_release[c] = dst_mask;
  end

  // Multiply write-backs that a linear slot granted now could meet on its bank.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_resv
    for (genvar j = 0; j < ResvWindow; j++) begin : g_slot
      assign resv[b][j] = mul_pend[ResvBase+j].wr &&
          mul_pend[ResvBase+j].dst[BANK_W-1:0] == BANK_W'(unsigned'(b));
    end
  end

  // WRITES PAST THEIR BUSY BIT
  // Includes the entry that clears its busy bit in this cycle, because idle_d looks at busy_d.
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_landing
    always_comb begin
      landing_soon[c] = 1'b0;
      for (int unsigned k = 0; k <= ClearAhead; k++) begin
        if (mul_pend[k].wr && mul_pend[k].ctx == CTX_W'(unsigned'(c))) landing_soon[c] = 1'b1;
        if (lin_pend[k].wr && lin_pend[k].ctx == CTX_W'(unsigned'(c))) landing_soon[c] = 1'b1;
      end
    end
  end

  // STORES IN FLIGHT

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_store
    logic late;
    logic early;
    always_comb begin
      late  = 1'b0;
      early = 1'b0;
      for (int unsigned k = 0; k < LinPendDepth; k++) begin
        if (lin_pend[k].store && lin_pend[k].ctx == CTX_W'(unsigned'(c))) begin
          early = 1'b1;
          if (k >= MacroBypassCycles) late = 1'b1;
        end
      end
    end
    assign store_pending[c] = late || (lin_seq_store && lin_ctx == CTX_W'(unsigned'(c)));
    assign store_any[c] = early || (lin_seq_store && lin_ctx == CTX_W'(unsigned'(c)));
  end

  // READINESS
  assign mul_seq_hot = ctx_decode(mul_ctx, mul_active);
  assign lin_seq_hot = ctx_decode(lin_ctx, lin_active);

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_ready
    always_comb begin
      for (int unsigned f = 0; f < NUM_FLAGS; f++) flag_pending[c][f] = (inflight_q[c][f] != '0);
    end

    assign quiet[c] = (busy_q[c] == '0) && !landing_soon[c] && (flag_pending[c] == '0) &&
        (leg_count_q[c] == '0) && !store_any[c] && !mul_seq_hot[c] && !lin_seq_hot[c] && !leg_held[c] && !barrier_held[c];

    hbv_sched_ready #(
        .ResvWindow(ResvWindow)
    ) u_ready (
        .head_i            (head[c]),
        .next_i            (next[c]),
        .head_valid_i      (head_valid[c]),
        .next_valid_i      (next_valid[c]),
        .pop_i             (pop[c]),
        .flush_i           (flush_hot[c]),
        .busy_i            (busy_q[c]),
        .src_release_i     (src_release[c]),
        .leg_release_i     (leg_release[c]),
        .dst_release_i     (dst_release[c]),
        .flag_pending_i    (flag_pending[c]),
        .lb_ok_i           (lb_valid_i[c*LB_SLOTS+:LB_SLOTS] & ~consumed_q[c]),
        .store_pending_i   (store_pending[c]),
        .quiet_i           (quiet[c]),
        .claim_i           (claim_q),
        .resv_i            (resv),
        .ready_mul_o       (ready_mul_d[c]),
        .ready_lin_o       (ready_lin_d[c]),
        .depend_lin_o      (depend_lin_d[c]),
        .ready_leg_o       (ready_leg_d[c]),
        .ready_barrier_o   (ready_barrier_d[c]),
        .head_dst_mask_o   (head_dst_mask[c]),
        .head_banks_o      (head_banks[c]),
        .head_flag_writes_o(head_flag_writes[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_mul_q     <= '0;
      ready_lin_q     <= '0;
      depend_lin_q    <= '0;
      ready_leg_q     <= '0;
      ready_barrier_q <= '0;
    end else begin
      ready_mul_q     <= ready_mul_d & ctx_enabled;
      ready_lin_q     <= ready_lin_d & ctx_enabled;
      depend_lin_q    <= depend_lin_d & ctx_enabled;
      ready_leg_q     <= ready_leg_d & ctx_enabled;
      ready_barrier_q <= ready_barrier_d & ctx_enabled;
    end
  end

  // LANE ISSUE
  hbv_sched_issue #(
      .AgeLimit   (AgeLimit),
      .HoldLimit  (HoldLimit),
      .mul_issue_t(mul_issue_t),
      .lin_issue_t(lin_issue_t),
      .leg_issue_t(leg_issue_t),
      .barrier_t  (barrier_t)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_mul_i      (ready_mul_q),
      .ready_lin_i      (ready_lin_q),
      .depend_lin_i     (depend_lin_q),
      .ready_leg_i      (ready_leg_q),
      .ready_barrier_i  (ready_barrier_q),
      .flush_hot_i      (flush_hot),
      .pop_i            (pop),
      .head_i           (head),
      .head_banks_i     (head_banks),
      .flags_i          (flags_q),
      .ctx_gen_i        (ctx_gen_i),
      .grant_mul_o      (grant_mul),
      .grant_lin_o      (grant_lin),
      .leg_sent_o       (leg_sent),
      .leg_take_o       (leg_take),
      .leg_held_o       (leg_held),
      .barrier_take_o   (barrier_take),
      .barrier_held_o   (barrier_held),
      .mul_active_o     (mul_active),
      .mul_ctx_o        (mul_ctx),
      .mul_emit_o       (mul_emit),
      .mul_slot_o       (mul_issue_slot),
      .lin_active_o     (lin_active),
      .lin_ctx_o        (lin_ctx),
      .lin_emit_o       (lin_emit),
      .lin_slot_o       (lin_issue_slot),
      .lin_store_o      (lin_seq_store),
      .claim_o          (claim_q),
      .mul_issue_valid_o(mul_issue_valid_o),
      .mul_issue_o      (mul_issue_o),
      .lin_issue_valid_o(lin_issue_valid_o),
      .lin_issue_o      (lin_issue_o),
      .leg_issue_valid_o(leg_issue_valid_o),
      .leg_ready_i      (leg_ready_i),
      .leg_issue_o      (leg_issue_o),
      .barrier_valid_o  (barrier_valid_o),
      .barrier_ready_i  (barrier_ready_i),
      .barrier_o        (barrier_o),
      .perf_mul_issue_o (perf_mul_issue_o),
      .perf_lin_issue_o (perf_lin_issue_o)
  );



  // PENDING WRITE-BACKS
  always_comb begin
    mul_pend_entry         = '0;
    mul_pend_entry.wr      = mul_issue_slot.wr;
    mul_pend_entry.flag_wr = mul_issue_slot.flag_wr;
    mul_pend_entry.ctx     = mul_ctx;
    mul_pend_entry.dst     = mul_issue_slot.dst.index[REG_W-1:0];
    lin_pend_entry         = '0;
    lin_pend_entry.wr      = lin_issue_slot.wr;
    lin_pend_entry.store   = (lin_issue_slot.op == 4'(LIN_STORE));
    lin_pend_entry.flag_wr = lin_issue_slot.flag_wr;
    lin_pend_entry.ctx     = lin_ctx;
    lin_pend_entry.dst     = lin_issue_slot.dst.index[REG_W-1:0];
  end

  hbv_sched_pending #(
      .entry_t(pend_t),
      .Depth  (MulPendDepth)
  ) u_mul_pending (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .insert_i      (mul_emit && (mul_issue_slot.wr || mul_issue_slot.flag_wr)),
      .insert_index_i($clog2(MulPendDepth)'(MulWbLat - 1 + 32'(mul_issue_slot.conflict))),
      .insert_entry_i(mul_pend_entry),
      .entries_o     (mul_pend)
  );

  hbv_sched_pending #(
      .entry_t(pend_t),
      .Depth  (LinPendDepth)
  ) u_lin_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .insert_i      (lin_emit && (lin_issue_slot.wr || lin_issue_slot.flag_wr || lin_issue_slot.op == 4'(LIN_STORE))),
      .insert_index_i($clog2(LinPendDepth)'(LinWbLat - 1 + 32'(lin_issue_slot.conflict))),
      .insert_entry_i(lin_pend_entry),
      .entries_o(lin_pend)
  );


  // SCOREBOARD
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_busy
    logic [NUM_REGS-1:0] set;
    logic [NUM_REGS-1:0] clear;
    assign set = (grant_mul[c] || grant_lin[c]) ? head_dst_mask[c] : '0;
    assign clear = clearing[c];
    assign busy_d[c] = (busy_q[c] & ~clear) | set;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) busy_q[c] <= '0;
      else busy_q[c] <= busy_d[c];
    end
  end

  // FLAGS
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_flags
    logic issue;
    logic push_writer;
    logic pop_writer;

    assign issue = grant_mul[c] || grant_lin[c];
    assign push_writer = push[c] && mop_writes_flag(push_data[c]);
    assign pop_writer = issue && head_flag_writes[c] != '0;

    always_comb begin
      for (int unsigned f = 0; f < NUM_FLAGS; f++) begin
        inflight_d[c][f] = inflight_q[c][f];
        if (pop_writer && head[c].flag_dst == FLAG_W'(f))
          inflight_d[c][f] = inflight_d[c][f] + head_flag_writes[c];
        if (mul_wb_valid_i && mul_wb_i.flag_wr && mul_wb_i.ctx == CTX_W'(unsigned'(c)) &&
            mul_wb_i.flag_dst == FLAG_W'(f))
          inflight_d[c][f] = inflight_d[c][f] - 1'b1;
        if (lin_wb_valid_i && lin_wb_i.flag_wr && lin_wb_i.ctx == CTX_W'(unsigned'(c)) &&
            lin_wb_i.flag_dst == FLAG_W'(f))
          inflight_d[c][f] = inflight_d[c][f] - 1'b1;
      end
      if (flush_hot[c]) queued_flags_d[c] = '0;
      else queued_flags_d[c] = queued_flags_q[c] + CountW'(push_writer) - CountW'(pop_writer);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[c]     <= '0;
        queued_flags_q[c] <= '0;
        flags_q[c]        <= '0;
        flag_busy_q[c]    <= 1'b0;
      end else begin
        inflight_q[c]     <= inflight_d[c];
        queued_flags_q[c] <= queued_flags_d[c];
        flag_busy_q[c]    <= (queued_flags_d[c] != '0) || (inflight_d[c] != '0);
        if (mul_wb_valid_i && mul_wb_i.flag_wr && mul_wb_i.ctx == CTX_W'(unsigned'(c)))
          flags_q[c][mul_wb_i.flag_dst] <= mul_wb_i.flag_value;
        if (lin_wb_valid_i && lin_wb_i.flag_wr && lin_wb_i.ctx == CTX_W'(unsigned'(c)))
          flags_q[c][lin_wb_i.flag_dst] <= lin_wb_i.flag_value;
      end
    end
  end

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_flags_out
    assign flags_o[c*NUM_FLAGS+:NUM_FLAGS] = flags_q[c];
  end

  assign flag_busy_o = flag_busy_q;

  // LOAD-BUFFER SLOTS TAKEN
  // The operand store clears a slot's valid bit a cycle or two after the LOAD, so the slot is
  // held here from the grant until the cleared bit is seen.
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_consumed
    logic [ LB_SLOTS-1:0] taken;
    logic [LB_SLOT_W-1:0] slot;
    assign slot = head[c].src_a.index[LB_SLOT_W-1:0];

    always_comb begin
      taken = '0;
      if (grant_lin[c] && head[c].op inside {MOP_LOAD, MOP_FP2_LOAD} &&
          head[c].src_a.space == SPACE_LB) begin
        taken[slot] = 1'b1;
        if (head[c].op == MOP_FP2_LOAD) taken[slot+1'b1] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) consumed_q[c] <= '0;
      else if (flush_hot[c]) consumed_q[c] <= '0;
      else consumed_q[c] <= (consumed_q[c] & lb_valid_i[c*LB_SLOTS+:LB_SLOTS]) | taken;
    end
  end

  // LEGENDRE COUNTS
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_leg_count
    logic retire;
    assign retire = leg_rsp_valid_i && leg_rsp_i.ctx == CTX_W'(unsigned'(c)) &&
        leg_rsp_i.gen == ctx_gen_i[c*GEN_W+:GEN_W] && leg_count_q[c] != '0;

    always_comb begin
      if (flush_hot[c]) leg_count_d[c] = '0;
      else leg_count_d[c] = leg_count_q[c] + LegCountW'(leg_sent[c]) - LegCountW'(retire);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) leg_count_q[c] <= '0;
      else leg_count_q[c] <= leg_count_d[c];
    end
  end

  // SPACE AND IDLE
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_status
    logic idle_d;
    assign idle_d = (count_next[c] == '0) && !pop[c] && (busy_d[c] == '0) && !landing_soon[c] &&
        (inflight_d[c] == '0) && (leg_count_d[c] == '0) && !store_any[c] && !mul_seq_hot[c] &&
        !lin_seq_hot[c] && !leg_held[c] && !barrier_held[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mop_space_q[c] <= 1'b0;
        idle_q[c]      <= 1'b1;
      end else begin
        mop_space_q[c] <= ctx_enabled[c] && count_next[c] < CountW'(MOP_QUEUE_DEPTH);
        idle_q[c]      <= idle_d || !ctx_enabled[c];
      end
    end
  end

  assign mop_space_o = mop_space_q;
  assign idle_o = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS


  a_one_bank_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wb_valid_i && mul_wb_i.wr && lin_wb_valid_i && lin_wb_i.wr |->
          mul_wb_i.dst[BANK_W-1:0] != lin_wb_i.dst[BANK_W-1:0]);
  a_one_bank_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_pend[0].wr && lin_pend[0].wr |-> mul_pend[0].dst[BANK_W-1:0] != lin_pend[0].dst[BANK_W-1:0]);

  a_mul_wb_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mul_wb_valid_i && mul_wb_i.wr) == mul_pend[0].wr);
  a_mul_wb_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_pend[0].wr |-> mul_wb_i.ctx == mul_pend[0].ctx && mul_wb_i.dst == mul_pend[0].dst);
  a_lin_wb_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lin_wb_valid_i && lin_wb_i.wr) == lin_pend[0].wr);
  a_lin_wb_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lin_pend[0].wr |-> lin_wb_i.ctx == lin_pend[0].ctx && lin_wb_i.dst == lin_pend[0].dst);

  a_barrier_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_valid_o |-> head_valid[barrier_o.ctx] &&
          head[barrier_o.ctx].op inside {MOP_DONE, MOP_FAIL});

  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_check
    logic [7:0] mul_wait_q;
    logic [7:0] lin_wait_q;
    logic [7:0] hold_wait_q;
    logic [3:0] hits;
    logic [NUM_REGS-1:0] landing;  // written back before the next read
    logic [NUM_REGS-1:0] clearing_now;
    logic [NUM_REGS-1:0] landing_leg;  // written back by the Legendre operand's read

    assign hits = {
      pair_mop_valid_i && pair_mop_i.ctx == CTX_W'(unsigned'(c)),
      g1_mop_valid_i && g1_mop_i.ctx == CTX_W'(unsigned'(c)),
      g2_mop_valid_i && g2_mop_i.ctx == CTX_W'(unsigned'(c)),
      map_mop_valid_i && map_mop_i.ctx == CTX_W'(unsigned'(c))
    };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mul_wait_q  <= '0;
        lin_wait_q  <= '0;
        hold_wait_q <= '0;
      end else begin
        mul_wait_q <= (ready_mul_q[c] && !flush_hot[c] && !grant_mul[c]) ? mul_wait_q + 1'b1 : '0;
        lin_wait_q <= (ready_lin_q[c] && !flush_hot[c] && !grant_lin[c]) ? lin_wait_q + 1'b1 : '0;
        hold_wait_q <= (depend_lin_q[c] && !flush_hot[c] && !grant_lin[c]) ?
            hold_wait_q + 1'b1 : '0;
      end
    end

    assign clearing_now = clearing[c];
    always_comb begin
      landing = '0;
      for (int unsigned k = ClearAhead; k + 1 < BypassCycles; k++) begin
        if (mul_pend[k].wr && mul_pend[k].ctx == CTX_W'(unsigned'(c)))
          landing |= reg_onehot(mul_pend[k].dst);
        if (lin_pend[k].wr && lin_pend[k].ctx == CTX_W'(unsigned'(c)))
          landing |= reg_onehot(lin_pend[k].dst);
      end
    end

    always_comb begin
      landing_leg = '0;
      for (int unsigned k = ClearAhead; k < XPORT_RD_ADDR + 32'(WriteThrough); k++) begin
        if (mul_pend[k].wr && mul_pend[k].ctx == CTX_W'(unsigned'(c)))
          landing_leg |= reg_onehot(mul_pend[k].dst);
        if (lin_pend[k].wr && lin_pend[k].ctx == CTX_W'(unsigned'(c)))
          landing_leg |= reg_onehot(lin_pend[k].dst);
      end
    end

    // A source may still be busy at the grant only if its write-back reaches the lane request,
    // and a destination only if its busy bit clears in this cycle.
    a_operands_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_mul[c] || grant_lin[c] |->
            ((mop_src_mask(
        head[c]
    ) & busy_q[c] & ~landing) | (head_dst_mask[c] & busy_q[c] & ~clearing_now)) == '0);
    // A Legendre operand's read reaches the macros XPORT_RD_ADDR cycles after the operand
    // store takes the issue, or later.
    a_leg_source_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leg_sent[c] |-> (reg_mask(
        head[c].src_a, 1'b1, 1'b0
    ) & busy_q[c] & ~landing_leg) == '0);
    // Every write of the context clears a busy bit that is still set, ClearAhead cycles before
    // it lands, so no busy bit of a later writer of the register is cleared.
    a_mul_wb_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mul_pend[ClearAhead].wr && mul_pend[ClearAhead].ctx == CTX_W'(unsigned'(c)) |->
            busy_q[c][mul_pend[ClearAhead].dst]);
    a_lin_wb_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lin_pend[ClearAhead].wr && lin_pend[ClearAhead].ctx == CTX_W'(unsigned'(c)) |->
            busy_q[c][lin_pend[ClearAhead].dst]);
    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hits));
    a_mul_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mul_wait_q < 8'(MulWaitBound));
    a_lin_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lin_wait_q < 8'(LinWaitBound));
    a_lin_hold_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_wait_q < 8'(LinHoldBound));
    a_flag_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mul_wb_valid_i && mul_wb_i.flag_wr && mul_wb_i.ctx == CTX_W'(unsigned'(c)) |->
            inflight_q[c][mul_wb_i.flag_dst] != '0);
    a_queued_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queued_flags_q[c] <= CountW'(MOP_QUEUE_DEPTH));
    a_leg_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leg_sent[c] |-> leg_count_q[c] != '1);
  end
`endif

endmodule
