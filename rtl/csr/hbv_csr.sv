// Host register block: AXI4-Lite slave, rings, tables, error log, interrupt and counters.
module hbv_csr #(
    parameter hbv_pkg::hbv_cfg_t Cfg        = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               rd_req_t   = hbv_pkg::hbv_rd_req_t,
    parameter type               rd_beat_t  = hbv_pkg::hbv_rd_beat_t,
    parameter type               wr_req_t   = hbv_pkg::hbv_wr_req_t,
    parameter type               wr_beat_t  = hbv_pkg::hbv_wr_beat_t,
    parameter type               wr_rsp_t   = hbv_pkg::hbv_wr_rsp_t,
    parameter type               desc_t     = hbv_pkg::hbv_desc_t,
    parameter type               cpl_t      = hbv_pkg::hbv_cpl_t,
    parameter type               const_wr_t = hbv_pkg::hbv_const_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [hbv_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,   // bits 1:0 select no register
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic [hbv_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                     3:0] s_axil_wstrb,    // every write is a full-word write
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    output logic [                     1:0] s_axil_bresp,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [hbv_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,   // bits 1:0 select no register
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    output logic [hbv_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                     1:0] s_axil_rresp,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,

    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,

    input  logic     rd_beat_valid_i,
    input  rd_beat_t rd_beat_i,
    output logic     rd_credit_o,

    output logic    wr_req_valid_o,
    input  logic    wr_req_ready_i,
    output wr_req_t wr_req_o,

    output logic     wr_beat_valid_o,
    input  logic     wr_beat_ready_i,
    output wr_beat_t wr_beat_o,

    input logic    wr_rsp_valid_i,
    input wr_rsp_t wr_rsp_i,

    output logic drain_o,
    input  logic bus_idle_i,

    output logic                            head_valid_o,
    output logic                            desc_valid_o,
    input  logic                            desc_ready_i,
    output logic                            desc_drop_o,
    output desc_t                           desc_o,
    output logic  [hbv_pkg::RING_IDX_W-1:0] desc_index_o,
    input  logic                            stage_busy_i,
    input  logic                            head_rejected_i,

    input  logic cpl_valid_i,
    output logic cpl_ready_o,
    input  cpl_t cpl_i,

    output logic                      abort_valid_o,
    output logic [hbv_pkg::TAG_W-1:0] abort_tag_o,

    input  logic                            jobs_busy_i,
    output logic                            const_locked_o,
    output logic [hbv_pkg::CONST_PARTS-1:0] const_complete_o,
    output logic [  hbv_pkg::DST_SLOTS-1:0] dst_valid_o,

    input logic        log_valid_i,
    input logic [ 7:0] log_code_i,
    input logic [23:0] log_info_i,

    output logic      const_wr_valid_o,
    output const_wr_t const_wr_o,

    output logic [hbv_pkg::DST_SLOTS*8-1:0] dst_len_o,
    input  logic                            dst_rd_en_i,
    input  logic [ hbv_pkg::DST_SLOT_W-1:0] dst_rd_slot_i,
    input  logic [                     5:0] dst_rd_word_i,
    output logic [                    31:0] dst_rd_data_o,

    input logic perf_mul_issue_i,
    input logic perf_lin_issue_i,

    output logic                             drbg_cmd_valid_o,
    output hbv_pkg::hbv_drbg_cmd_t           drbg_cmd_o,
    output logic                      [31:0] drbg_interval_o,
    input  hbv_pkg::hbv_drbg_status_t        drbg_status_i,
    input  logic                             drbg_event_valid_i,
    input  hbv_pkg::hbv_drbg_event_e         drbg_event_i,
    output logic                             drbg_seeded_o,  // INSTANTIATED as admission sees it

    output logic irq_o
);

  import hbv_pkg::*;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegSqBaseLo = 12'h010;
  localparam logic [11:0] RegSqBaseHi = 12'h014;
  localparam logic [11:0] RegSqHead = 12'h018;
  localparam logic [11:0] RegSqTail = 12'h01c;
  localparam logic [11:0] RegCqBaseLo = 12'h020;
  localparam logic [11:0] RegCqBaseHi = 12'h024;
  localparam logic [11:0] RegCqTail = 12'h028;
  localparam logic [11:0] RegCqHead = 12'h02c;
  localparam logic [11:0] RegAbort = 12'h030;
  localparam logic [11:0] RegRestart = 12'h034;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegIrqCoalesce = 12'h048;
  localparam logic [11:0] RegSticky = 12'h050;
  localparam logic [11:0] RegErrlog = 12'h060;
  localparam logic [11:0] RegErrlogCount = 12'h064;
  localparam logic [11:0] RegConstCtrl = 12'h080;
  localparam logic [11:0] RegConstIndex = 12'h084;
  localparam logic [11:0] RegConstData = 12'h088;
  localparam logic [11:0] RegDstStageLen = 12'h090;
  localparam logic [11:0] RegDstStageData = 12'h094;
  localparam logic [11:0] RegDstCommit = 12'h098;
  localparam logic [11:0] RegDstValid = 12'h09c;
  localparam logic [11:0] RegPerfBase = 12'h0c0;  // four counters, 8 bytes each
  localparam logic [11:0] RegDrbgSeed0 = 12'h100;  // twelve words
  localparam logic [11:0] RegDrbgCtrl = 12'h130;
  localparam logic [11:0] RegDrbgStatus = 12'h134;
  localparam logic [11:0] RegDrbgInterval = 12'h138;

  localparam logic [31:0] IdValue = 32'h4842_4c53;
  localparam int unsigned NumCounters = 4;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned ConstWords = FP_W / AXIL_DATA_W;
  localparam logic HasBatch = hbv_has_batch(Cfg);

  // STICKY BITS
  localparam int unsigned StUnlock = 0;
  localparam int unsigned StConstWrite = 1;
  localparam int unsigned StDstCommit = 2;
  localparam int unsigned StFetch = 3;
  localparam int unsigned StCplWrite = 4;
  localparam int unsigned StOverflow = 5;
  localparam int unsigned StAbortTag = 6;
  localparam int unsigned StDrbgRefused = 7;
  localparam int unsigned StDrbgReseed = 8;
  localparam int unsigned StDrbgSelftest = 9;
  localparam int unsigned StickyW = 10;

  // SHARED SIGNALS
  logic                   ring_desc_valid;
  logic                   dst_busy;
  logic                   read_en;
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic                   dst_commit;
  logic                   commit_wait_q;

  // AXI4-LITE WRITE
  // Address and data are taken in either order. A write is held while the DST copy runs or an
  // event of the previous write still waits for the error log. The response of a DST commit
  // waits for the end of the copy, so the host sees the slot valid once the write completes.
  logic                   running_q;
  logic                   aw_held_q;
  logic [AXIL_ADDR_W-1:2] aw_addr_q;
  logic                   w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic                   write_hold;
  logic                   write_en;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign s_axil_awready = running_q && !aw_held_q;
  assign s_axil_wready  = running_q && !w_held_q;
  assign s_axil_bresp   = AXI_RESP_OKAY;
  assign write_en       = aw_held_q && w_held_q && !s_axil_bvalid && !commit_wait_q && !write_hold;
  assign write_addr     = {aw_addr_q, 2'b00};
  assign write_data     = w_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q     <= 1'b0;
      w_held_q      <= 1'b0;
      s_axil_bvalid <= 1'b0;
      commit_wait_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held_q <= 1'b1;
      else if (write_en) aw_held_q <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held_q <= 1'b1;
      else if (write_en) w_held_q <= 1'b0;
      if (write_en && !dst_commit) s_axil_bvalid <= 1'b1;
      else if (commit_wait_q && !dst_busy) s_axil_bvalid <= 1'b1;
      else if (s_axil_bready) s_axil_bvalid <= 1'b0;
      if (dst_commit) commit_wait_q <= 1'b1;
      else if (!dst_busy) commit_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    if (s_axil_wvalid && s_axil_wready) w_data_q <= s_axil_wdata;
  end

  function automatic logic wr_hit(logic enable, logic [AXIL_ADDR_W-1:0] address,
                                  logic [AXIL_ADDR_W-1:0] offset);
    return enable && (address == offset);
  endfunction

  // CONTROL AND RING REGISTERS
  logic                  enable_q;
  logic [AXI_ADDR_W-1:6] sq_base_q;
  logic [RING_IDX_W-1:0] sq_tail_q;
  logic [AXI_ADDR_W-1:4] cq_base_q;
  logic [RING_IDX_W-1:0] cq_head_q;
  logic                  sq_restart;
  logic                  cq_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      drain_o       <= 1'b0;
      sq_base_q     <= '0;
      sq_tail_q     <= '0;
      cq_base_q     <= '0;
      cq_head_q     <= '0;
      abort_valid_o <= 1'b0;
      abort_tag_o   <= '0;
      sq_restart    <= 1'b0;
      cq_restart    <= 1'b0;
    end else begin
      abort_valid_o <= wr_hit(write_en, write_addr, RegAbort);
      sq_restart    <= wr_hit(write_en, write_addr, RegRestart) && write_data[0];
      cq_restart    <= wr_hit(write_en, write_addr, RegRestart) && write_data[1];
      if (wr_hit(write_en, write_addr, RegCtrl)) begin
        enable_q <= write_data[0];
        drain_o  <= write_data[1];
      end
      if (wr_hit(write_en, write_addr, RegSqBaseLo)) sq_base_q[31:6] <= write_data[31:6];
      if (wr_hit(write_en, write_addr, RegSqBaseHi)) sq_base_q[63:32] <= write_data;
      if (wr_hit(write_en, write_addr, RegSqTail)) sq_tail_q <= write_data[RING_IDX_W-1:0];
      if (wr_hit(write_en, write_addr, RegCqBaseLo)) cq_base_q[31:4] <= write_data[31:4];
      if (wr_hit(write_en, write_addr, RegCqBaseHi)) cq_base_q[63:32] <= write_data;
      if (wr_hit(write_en, write_addr, RegCqHead)) cq_head_q <= write_data[RING_IDX_W-1:0];
      if (wr_hit(write_en, write_addr, RegAbort)) abort_tag_o <= write_data[TAG_W-1:0];
    end
  end

  // RINGS
  logic [RING_IDX_W-1:0] sq_head;
  logic [RING_IDX_W-1:0] cq_tail;
  logic                  sq_stopped;
  logic                  cq_stopped;
  logic                  ring_idle;
  logic                  fetch_error;
  logic                  write_error;
  logic                  cpl_written;

  hbv_csr_ring #(
      .rd_req_t (rd_req_t),
      .rd_beat_t(rd_beat_t),
      .wr_req_t (wr_req_t),
      .wr_beat_t(wr_beat_t),
      .wr_rsp_t (wr_rsp_t),
      .desc_t   (desc_t),
      .cpl_t    (cpl_t)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_q && !dst_busy),
      .sq_base_i      (sq_base_q),
      .sq_tail_i      (sq_tail_q),
      .sq_head_o      (sq_head),
      .sq_stopped_o   (sq_stopped),
      .sq_restart_i   (sq_restart),
      .cq_base_i      (cq_base_q),
      .cq_head_i      (cq_head_q),
      .cq_tail_o      (cq_tail),
      .cq_stopped_o   (cq_stopped),
      .cq_restart_i   (cq_restart),
      .idle_o         (ring_idle),
      .fetch_error_o  (fetch_error),
      .write_error_o  (write_error),
      .cpl_written_o  (cpl_written),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_i      (rd_beat_i),
      .rd_credit_o    (rd_credit_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i),
      .head_valid_o   (head_valid_o),
      .desc_valid_o   (ring_desc_valid),
      .desc_ready_i   (desc_ready_i && !dst_busy),
      .desc_drop_o    (desc_drop_o),
      .desc_o         (desc_o),
      .desc_index_o   (desc_index_o),
      .stage_busy_i   (stage_busy_i),
      .head_rejected_i(head_rejected_i),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_i          (cpl_i)
  );

  // TABLE REFUSALS
  // A descriptor on offer, or taken in the previous cycle, counts as a job being validated, so
  // an unlock or commit in the same cycle as an admission is refused. So does a first beat on
  // its way to admission.
  logic desc_taken_q;
  logic tables_busy;

  assign desc_valid_o = ring_desc_valid && !dst_busy;
  assign tables_busy  = jobs_busy_i || head_valid_o || ring_desc_valid || desc_taken_q || dst_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_taken_q <= 1'b0;
    else desc_taken_q <= (desc_valid_o && desc_ready_i) || head_valid_o;
  end

  // CONSTANT TABLE WINDOW
  logic                        lock_q;
  logic [         CONST_W-1:0] const_index_q;
  logic [                 3:0] const_word_q;
  logic [FP_W-AXIL_DATA_W-1:0] const_stage_q;
  logic                        const_write;
  logic                        const_last;
  logic                        const_loaded;
  logic                        const_refused;
  logic                        const_accepted;
  logic                        lock_write;
  logic                        unlock_write;
  logic                        unlock_refused;
  logic                        unlock_accepted;

  // A write of 0 to an unlocked table is neither refused nor accepted, so it leaves the written
  // bits alone.
  assign lock_write = wr_hit(write_en, write_addr, RegConstCtrl) && write_data[0];
  assign unlock_write = wr_hit(write_en, write_addr, RegConstCtrl) && !write_data[0];
  assign unlock_refused = unlock_write && lock_q && tables_busy;
  assign unlock_accepted = unlock_write && lock_q && !tables_busy;

  assign const_write = wr_hit(write_en, write_addr, RegConstData);
  assign const_last = const_word_q == 4'(ConstWords - 1);
  assign const_loaded = (32'(const_index_q) >= CONST_LOADED_BASE) &&
      (32'(const_index_q) < NUM_CONSTS);
  assign const_refused = const_write && (lock_q || (const_last && !const_loaded));
  assign const_accepted = const_write && !lock_q && const_last && const_loaded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q           <= 1'b0;
      const_index_q    <= '0;
      const_word_q     <= '0;
      const_wr_valid_o <= 1'b0;
    end else begin
      const_wr_valid_o <= const_accepted;
      if (lock_write) lock_q <= 1'b1;
      else if (unlock_accepted) lock_q <= 1'b0;
      if (wr_hit(write_en, write_addr, RegConstIndex)) begin
        const_index_q <= write_data[CONST_W-1:0];
        const_word_q  <= '0;
      end
      if (const_write && !lock_q) const_word_q <= const_last ? '0 : const_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (const_write && !lock_q) begin
      for (int unsigned i = 0; i < ConstWords - 1; i++) begin
        if (const_word_q == 4'(i)) const_stage_q[i*AXIL_DATA_W+:AXIL_DATA_W] <= write_data;
      end
      if (const_last) begin
        const_wr_o.index <= const_index_q;
        const_wr_o.data  <= {write_data, const_stage_q};
      end
    end
  end

  assign const_locked_o = lock_q;

  // WRITTEN ENTRIES AND PART RECORD
  // The record is taken from the written bits as they stand after the edge at which the lock
  // takes effect, so an entry completed at that edge counts.
  localparam int unsigned LoadedW = $clog2(CONST_LOADED);
  localparam int unsigned G2First = CONST_G2_FIRST - CONST_LOADED_BASE;
  localparam int unsigned G2Last = CONST_G2_LAST - CONST_LOADED_BASE;
  localparam int unsigned G1First = CONST_G1_FIRST - CONST_LOADED_BASE;
  localparam int unsigned G1Last = CONST_G1_LAST - CONST_LOADED_BASE;

  logic [CONST_LOADED-1:0] written_q;
  logic [CONST_LOADED-1:0] written_next;
  logic [     LoadedW-1:0] const_entry;
  logic [ CONST_PARTS-1:0] complete_q;
  logic [ CONST_PARTS-1:0] complete_next;

  assign const_entry = LoadedW'(const_index_q - CONST_W'(CONST_LOADED_BASE));

  always_comb begin
    written_next = written_q;
    if (unlock_accepted) written_next = '0;
    if (const_accepted) written_next[const_entry] = 1'b1;
  end

  always_comb begin
    complete_next                = '0;
    complete_next[CONST_PART_G2] = &written_next[G2Last:G2First];
    complete_next[CONST_PART_G1] = &written_next[G1Last:G1First];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      complete_q <= '0;
    end else begin
      written_q <= written_next;
      if (unlock_accepted) complete_q <= '0;
      else if (lock_write) complete_q <= complete_next;
    end
  end

  assign const_complete_o = complete_q;

  // DST TABLE
  logic [7:0] dst_stage_len;
  logic       dst_refused;

  assign dst_refused = wr_hit(
      write_en, write_addr, RegDstCommit
  ) && (tables_busy || (dst_stage_len == '0));
  assign dst_commit = wr_hit(write_en, write_addr, RegDstCommit) && !dst_refused;

  hbv_csr_dst u_dst (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stage_write_i    (wr_hit(write_en, write_addr, RegDstStageData)),
      .stage_data_i     (write_data),
      .stage_len_write_i(wr_hit(write_en, write_addr, RegDstStageLen)),
      .stage_len_i      (write_data[7:0]),
      .stage_len_o      (dst_stage_len),
      .commit_i         (dst_commit),
      .commit_slot_i    (write_data[DST_SLOT_W-1:0]),
      .busy_o           (dst_busy),
      .dst_valid_o      (dst_valid_o),
      .dst_len_o        (dst_len_o),
      .dst_rd_en_i      (dst_rd_en_i),
      .dst_rd_slot_i    (dst_rd_slot_i),
      .dst_rd_word_i    (dst_rd_word_i),
      .dst_rd_data_o    (dst_rd_data_o)
  );

  // DRBG REGISTERS
  // An accepted command is sent in the next cycle, and the staging words are cleared at the end
  // of that cycle. Every command is refused in the send cycle and the one after it, so that the
  // unit's own BUSY has time to rise before the next command is judged.
  localparam int unsigned SeedIndexW = $clog2(DRBG_SEED_WORDS);
  localparam int unsigned SeedBytes = DRBG_SEED_WORDS * 4;
  localparam int unsigned EntropyBytes = DRBG_ENTROPY_WORDS * 4;

  logic                   drbg_refused;
  logic [AXIL_DATA_W-1:0] drbg_status_word;
  logic [AXIL_DATA_W-1:0] drbg_interval;
  logic                   drbg_reseed_event;
  logic                   drbg_selftest_event;

  if (HasBatch) begin : g_drbg
    logic         [DRBG_SEED_WORDS-1:0] seed_written_q;
    logic         [    AXIL_DATA_W-1:0] seed_q          [DRBG_SEED_WORDS];
    logic                               sent_q;
    hbv_drbg_op_e                       op_q;
    logic         [    AXIL_DATA_W-1:0] interval_q;
    hbv_drbg_op_e                       command;
    logic                               busy;
    logic                               command_write;
    logic                               command_allowed;
    logic                               accepted;
    logic                               seed_write;
    logic         [     SeedIndexW-1:0] seed_index;
    logic         [    SeedBytes*8-1:0] seed_string;

    assign command = hbv_drbg_op_e'(write_data[1:0]);
    assign command_write = wr_hit(write_en, write_addr, RegDrbgCtrl) && command != DRBG_OP_NONE;
    assign seed_index = write_addr[SeedIndexW+1:2];
    assign seed_write = write_en && write_addr >= RegDrbgSeed0 && write_addr < RegDrbgCtrl;
    assign busy = drbg_status_i.busy || drbg_cmd_valid_o || sent_q;

    always_comb begin
      case (command)
        DRBG_OP_INSTANTIATE: command_allowed = &seed_written_q;
        DRBG_OP_RESEED:
        command_allowed = &seed_written_q[DRBG_ENTROPY_WORDS-1:0] && drbg_status_i.instantiated;
        DRBG_OP_UNINSTANTIATE: command_allowed = !tables_busy;
        default: command_allowed = 1'b0;
      endcase
    end

    assign drbg_refused = command_write && (busy || !command_allowed);
    assign accepted     = command_write && !busy && command_allowed;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_written_q   <= '0;
        drbg_cmd_valid_o <= 1'b0;
        sent_q           <= 1'b0;
        op_q             <= DRBG_OP_NONE;
        interval_q       <= '1;
        for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) seed_q[i] <= '0;
      end else begin
        drbg_cmd_valid_o <= accepted;
        sent_q           <= drbg_cmd_valid_o;
        if (accepted) op_q <= command;
        if (drbg_cmd_valid_o) begin
          seed_written_q <= '0;
          for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) seed_q[i] <= '0;
        end
        if (seed_write) begin
          seed_written_q[seed_index] <= 1'b1;
          seed_q[seed_index]    <= write_data;
        end
        if (wr_hit(write_en, write_addr, RegDrbgInterval) && write_data != '0)
          interval_q <= write_data;
      end
    end

    // Byte k of the seed string is byte k mod 4 of word k / 4, and the string's first byte goes
    // to the top of each vector.
    always_comb begin
      for (int unsigned k = 0; k < SeedBytes; k++) begin
        seed_string[(SeedBytes-1-k)*8+:8] = seed_q[k/4][(k%4)*8+:8];
      end
    end

    assign drbg_cmd_o.op = op_q;
    assign drbg_cmd_o.entropy = seed_string[SeedBytes*8-1-:EntropyBytes*8];
    assign drbg_cmd_o.nonce = seed_string[(SeedBytes-EntropyBytes)*8-1:0];
    assign drbg_interval_o = interval_q;
    assign drbg_interval = interval_q;
    assign drbg_status_word = {
      4'd0,
      seed_written_q,
      12'd0,
      drbg_status_i.selftest_failed,
      drbg_status_i.reseed_required,
      busy,
      drbg_status_i.instantiated
    };

    assign drbg_reseed_event = drbg_event_valid_i && drbg_event_i == DRBG_EVENT_RESEED_REQUIRED;
    assign drbg_selftest_event = drbg_event_valid_i && drbg_event_i == DRBG_EVENT_SELFTEST_FAILED;

    // Hide INSTANTIATED from admission while an UNINSTANTIATE is on its way, because the DRBG
    // clears it only once it has taken the command. A descriptor that reaches validation in those
    // cycles then completes NO_SEED, and the command and admission fall in one order as an unlock
    // and admission do.
    assign drbg_seeded_o = drbg_status_i.instantiated && !(busy && op_q == DRBG_OP_UNINSTANTIATE);
  end else begin : g_no_drbg
    // A build without batch verification has no DRBG, so its registers read 0 and take no write.
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_drbg;
`pragma diagnostic pop
    assign unused_drbg         = ^{drbg_status_i, drbg_event_valid_i, drbg_event_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign drbg_refused        = 1'b0;
    assign drbg_status_word    = '0;
    assign drbg_interval       = '0;
    assign drbg_reseed_event   = 1'b0;
    assign drbg_selftest_event = 1'b0;
    assign drbg_seeded_o       = 1'b0;
    assign drbg_cmd_valid_o    = 1'b0;
    assign drbg_cmd_o          = '0;
    assign drbg_interval_o     = '1;
  end

  // ERROR EVENTS
  // Job-table entries go to the log at once. Events of this block and of the DRBG wait in their
  // own registers, and a register write is held while its event waits.
  typedef struct packed {
    logic [6:0]  code;
    logic [23:0] info;
  } log_entry_t;

  logic                                reg_event_q;
  log_entry_t                          reg_entry_q;
  logic                                fetch_event_q;
  log_entry_t                          fetch_entry_q;
  logic                                cpl_event_q;
  log_entry_t                          cpl_entry_q;
  logic                                reseed_event_q;
  logic                                selftest_event_q;
  logic                                log_push;
  log_entry_t                          log_entry;
  logic                                log_ready;
  logic                                log_pop;
  logic                                log_valid;
  log_entry_t                          log_head;
  logic       [$clog2(LogDepth+1)-1:0] log_count;
  logic                                take_fetch;
  logic                                take_cpl;
  logic                                take_reg;
  logic                                take_reseed;
  logic                                take_selftest;
  logic       [           StickyW-1:0] sticky_q;
  logic       [           StickyW-1:0] sticky_set;

  assign write_hold = reg_event_q || dst_busy;
  assign take_fetch = fetch_event_q && !log_valid_i;
  assign take_cpl = cpl_event_q && !log_valid_i && !fetch_event_q;
  assign take_reseed = reseed_event_q && !log_valid_i && !fetch_event_q && !cpl_event_q;
  assign take_selftest = selftest_event_q && !log_valid_i && !fetch_event_q && !cpl_event_q &&
      !reseed_event_q;
  assign take_reg = reg_event_q && !log_valid_i && !fetch_event_q && !cpl_event_q &&
      !reseed_event_q && !selftest_event_q;
  assign log_push = log_valid_i || fetch_event_q || cpl_event_q || reseed_event_q ||
      selftest_event_q || reg_event_q;

  always_comb begin
    if (log_valid_i) log_entry = '{code: log_code_i[6:0], info: log_info_i};
    else if (fetch_event_q) log_entry = fetch_entry_q;
    else if (cpl_event_q) log_entry = cpl_entry_q;
    else if (reseed_event_q) log_entry = '{code: LOG_DRBG_RESEED_REQUIRED[6:0], info: '0};
    else if (selftest_event_q) log_entry = '{code: LOG_DRBG_SELFTEST_FAILED[6:0], info: '0};
    else log_entry = reg_entry_q;
  end

  always_comb begin
    sticky_set                 = '0;
    sticky_set[StUnlock]       = unlock_refused;
    sticky_set[StConstWrite]   = const_refused;
    sticky_set[StDstCommit]    = dst_refused;
    sticky_set[StFetch]        = fetch_error;
    sticky_set[StCplWrite]     = write_error;
    sticky_set[StOverflow]     = log_push && !log_ready;
    sticky_set[StAbortTag]     = log_valid_i && (log_code_i == LOG_ABORT_UNKNOWN_TAG);
    sticky_set[StDrbgRefused]  = drbg_refused;
    sticky_set[StDrbgReseed]   = drbg_reseed_event;
    sticky_set[StDrbgSelftest] = drbg_selftest_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_event_q      <= 1'b0;
      fetch_event_q    <= 1'b0;
      cpl_event_q      <= 1'b0;
      reseed_event_q   <= 1'b0;
      selftest_event_q <= 1'b0;
      sticky_q         <= '0;
    end else begin
      if (take_reg) reg_event_q <= 1'b0;
      else if (unlock_refused || const_refused || dst_refused || drbg_refused) reg_event_q <= 1'b1;
      if (take_reseed) reseed_event_q <= 1'b0;
      else if (drbg_reseed_event) reseed_event_q <= 1'b1;
      if (take_selftest) selftest_event_q <= 1'b0;
      else if (drbg_selftest_event) selftest_event_q <= 1'b1;
      if (take_fetch) fetch_event_q <= 1'b0;
      else if (fetch_error) fetch_event_q <= 1'b1;
      if (take_cpl) cpl_event_q <= 1'b0;
      else if (write_error) cpl_event_q <= 1'b1;
      sticky_q <= (sticky_q & ~(wr_hit(
          write_en, write_addr, RegSticky
      ) ? write_data[StickyW-1:0] : '0)) | sticky_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (unlock_refused) reg_entry_q <= '{code: LOG_UNLOCK_REFUSED[6:0], info: '0};
    if (const_refused)
      reg_entry_q <= '{code: LOG_CONST_WRITE_REFUSED[6:0], info: 24'(const_index_q)};
    if (dst_refused)
      reg_entry_q <= '{code: LOG_DST_COMMIT_REFUSED[6:0], info: 24'(write_data[DST_SLOT_W-1:0])};
    if (drbg_refused) reg_entry_q <= '{code: LOG_DRBG_REFUSED[6:0], info: 24'(write_data[1:0])};
    if (fetch_error) fetch_entry_q <= '{code: LOG_SQ_FETCH_ERROR[6:0], info: 24'(desc_index_o)};
    if (write_error) cpl_entry_q <= '{code: LOG_CQ_WRITE_ERROR[6:0], info: 24'(cq_tail)};
  end

  hbv_fifo #(
      .data_t(log_entry_t),
      .Depth (LogDepth)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (log_push),
      .in_ready_o (log_ready),
      .in_data_i  (log_entry),
      .out_valid_o(log_valid),
      .out_ready_i(log_pop),
      .out_data_o (log_head),
      .count_o    (log_count)
  );

  // INTERRUPT
  logic [ 1:0] irq_status_q;
  logic [ 1:0] irq_enable_q;
  logic [ 7:0] coalesce_count_q;
  logic [15:0] coalesce_timer_q;
  logic [ 7:0] pending_q;
  logic [15:0] waited_q;
  logic [ 7:0] threshold;
  logic [ 7:0] pending_next;
  logic        timer_expired;
  logic        raise;

  assign threshold = (coalesce_count_q == '0) ? 8'd1 : coalesce_count_q;
  assign pending_next = pending_q + 8'(cpl_written && (pending_q != 8'hff));
  assign timer_expired = (coalesce_timer_q != '0) && (pending_q != '0) &&
      (waited_q + 1'b1 >= coalesce_timer_q);
  assign raise = (pending_next >= threshold) || timer_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      coalesce_count_q <= 8'd1;
      coalesce_timer_q <= '0;
      pending_q        <= '0;
      waited_q         <= '0;
      irq_o            <= 1'b0;
    end else begin
      if (wr_hit(write_en, write_addr, RegIrqEnable)) irq_enable_q <= write_data[1:0];
      if (wr_hit(write_en, write_addr, RegIrqCoalesce)) begin
        coalesce_count_q <= write_data[7:0];
        coalesce_timer_q <= write_data[31:16];
      end
      irq_status_q <= (irq_status_q & ~(wr_hit(
          write_en, write_addr, RegIrqStatus
      ) ? write_data[1:0] : 2'b00)) | {|sticky_set || log_push, raise};
      if (raise) begin
        pending_q <= '0;
        waited_q  <= '0;
      end else begin
        pending_q <= pending_next;
        waited_q  <= (pending_q != '0) ? waited_q + 1'b1 : '0;
      end
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  // PERFORMANCE COUNTERS
  logic [63:0] counter_q[NumCounters];
  logic [31:0] shadow_q[NumCounters];
  logic [NumCounters-1:0] count_event;

  assign count_event = {cpl_written, perf_lin_issue_i, perf_mul_issue_i, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        counter_q[i] <= '0;
        shadow_q[i]  <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        counter_q[i] <= counter_q[i] + 64'(count_event[i]);
        if (read_en && (read_addr == RegPerfBase + 12'(8 * i))) shadow_q[i] <= counter_q[i][63:32];
      end
    end
  end

  // AXI4-LITE READ
  logic [AXIL_DATA_W-1:0] read_data;
  logic                   status_idle;

  assign s_axil_arready = running_q && !s_axil_rvalid;
  assign s_axil_rresp   = AXI_RESP_OKAY;
  assign read_en        = s_axil_arvalid && s_axil_arready;
  assign read_addr      = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  assign log_pop        = read_en && (read_addr == RegErrlog) && log_valid;
  assign status_idle    = !jobs_busy_i && ring_idle;

  always_comb begin
    read_data = '0;
    case (read_addr)
      RegId: read_data = IdValue;
      RegBuild:
      read_data = {
        8'(VERSION_MAJOR),
        8'(VERSION_MINOR),
        6'd0,
        Cfg.has_g1,
        Cfg.has_pairing,
        8'(Cfg.num_contexts)
      };
      RegCtrl: read_data = {30'd0, drain_o, enable_q};
      RegStatus: read_data = {27'd0, bus_idle_i, lock_q, cq_stopped, sq_stopped, status_idle};
      RegSqBaseLo: read_data = {sq_base_q[31:6], 6'd0};
      RegSqBaseHi: read_data = sq_base_q[63:32];
      RegSqHead: read_data = 32'(sq_head);
      RegSqTail: read_data = 32'(sq_tail_q);
      RegCqBaseLo: read_data = {cq_base_q[31:4], 4'd0};
      RegCqBaseHi: read_data = cq_base_q[63:32];
      RegCqTail: read_data = 32'(cq_tail);
      RegCqHead: read_data = 32'(cq_head_q);
      RegIrqStatus: read_data = 32'(irq_status_q);
      RegIrqEnable: read_data = 32'(irq_enable_q);
      RegIrqCoalesce: read_data = {coalesce_timer_q, 8'd0, coalesce_count_q};
      RegSticky: read_data = 32'(sticky_q);
      RegErrlog: read_data = log_valid ? {1'b1, log_head.code, log_head.info} : '0;
      RegErrlogCount: read_data = 32'(log_count);
      RegConstCtrl:
      read_data = {29'd0, complete_q[CONST_PART_G1], complete_q[CONST_PART_G2], lock_q};
      RegConstIndex: read_data = 32'(const_index_q);
      RegDstStageLen: read_data = 32'(dst_stage_len);
      RegDstValid: read_data = 32'(dst_valid_o);
      RegDrbgStatus: read_data = drbg_status_word;
      RegDrbgInterval: read_data = drbg_interval;
      default: begin
        for (int unsigned i = 0; i < NumCounters; i++) begin
          if (read_addr == RegPerfBase + 12'(8 * i)) read_data = counter_q[i][31:0];
          if (read_addr == RegPerfBase + 12'(8 * i + 4)) read_data = shadow_q[i];
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_rvalid <= 1'b0;
    end else if (read_en) begin
      s_axil_rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en) s_axil_rdata <= read_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wstrb_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_wvalid |-> !$isunknown(
      s_axil_wstrb
  ));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ));
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {unlock_refused, const_refused, dst_refused, drbg_refused}
  ));
  a_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (unlock_refused || const_refused || dst_refused || drbg_refused) |-> !reg_event_q);
  a_fetch_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_error |-> !fetch_event_q);
  a_cpl_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_error |-> !cpl_event_q);

  // Written bits and part record
  logic [CONST_LOADED-1:0] written_last_q;
  logic [CONST_LOADED-1:0] written_port;
  logic [ CONST_PARTS-1:0] complete_last_q;
  logic [ CONST_PARTS-1:0] complete_now;
  logic                    lock_last_q;
  logic                    unlock_last_q;
  logic                    record_event_q;

  always_ff @(posedge clk_i) begin
    written_last_q  <= written_q;
    complete_last_q <= complete_q;
    lock_last_q     <= lock_q;
    unlock_last_q   <= unlock_accepted;
    record_event_q  <= lock_write || unlock_accepted;
  end

  assign written_port = const_wr_valid_o ?
      CONST_LOADED'(1) << (32'(const_wr_o.index) - CONST_LOADED_BASE) : '0;

  always_comb begin
    complete_now                = '0;
    complete_now[CONST_PART_G2] = &written_q[G2Last:G2First];
    complete_now[CONST_PART_G1] = &written_q[G1Last:G1First];
  end

  a_written_by_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (written_q & ~written_last_q & ~written_port) == '0 && (written_port & ~written_q) == '0);
  a_written_cleared_at_unlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (written_last_q & ~written_q) != '0 |-> written_q == '0 && unlock_last_q);
  a_written_stable_while_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_q && lock_last_q |-> written_q == written_last_q);
  a_record_at_lock_or_unlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete_q != complete_last_q |-> record_event_q);
  a_record_zero_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_q |-> complete_q == '0);
  a_record_of_written_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> complete_q == complete_now);
  a_loaded_write_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      const_wr_valid_o |-> 32'(const_wr_o.index) >= CONST_LOADED_BASE &&
          32'(const_wr_o.index) < NUM_CONSTS);

  // DRBG commands and events
  if (HasBatch) begin : g_drbg_checks
    a_drbg_cmd_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o |-> !drbg_status_i.busy);
    a_drbg_cmd_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drbg_cmd_valid_o |=> !drbg_cmd_valid_o);
    a_drbg_cmd_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o |-> drbg_cmd_o.op != DRBG_OP_NONE);
    a_drbg_instantiate_seeded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o && drbg_cmd_o.op == DRBG_OP_INSTANTIATE |-> &g_drbg.seed_written_q);
    a_drbg_reseed_seeded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o && drbg_cmd_o.op == DRBG_OP_RESEED |->
            &g_drbg.seed_written_q[DRBG_ENTROPY_WORDS-1:0] && $past(
        drbg_status_i.instantiated
    ));
    a_drbg_uninstantiate_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o && drbg_cmd_o.op == DRBG_OP_UNINSTANTIATE |-> $past(
        !tables_busy
    ));
    logic drbg_cleared_q;  // the last command accepted was UNINSTANTIATE

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) drbg_cleared_q <= 1'b0;
      else if (g_drbg.accepted) drbg_cleared_q <= g_drbg.command == DRBG_OP_UNINSTANTIATE;
    end

    a_drbg_uninstantiate_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drbg_cleared_q |-> !drbg_seeded_o);
    a_drbg_seed_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_cmd_valid_o |=> g_drbg.seed_written_q == '0 && drbg_cmd_o.entropy == '0 &&
            drbg_cmd_o.nonce == '0);
    a_drbg_interval_nonzero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drbg_interval_o != '0);
    a_reseed_event_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drbg_reseed_event |-> !reseed_event_q);
    a_selftest_event_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drbg_selftest_event |-> !selftest_event_q);
  end else begin : g_no_drbg_checks
    a_drbg_absent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !drbg_cmd_valid_o && sticky_q[StDrbgSelftest:StDrbgRefused] == '0);
  end
`endif

endmodule
