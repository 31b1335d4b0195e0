// Unit testbench of hbv_csr with hbv_dma, the AXI4 memory model and a job-table model.
`ifndef HBV_CSR_CFG
`define HBV_CSR_CFG hbv_pkg::HBV_CFG_DEFAULT
`endif

module tb_hbv_csr;
  import hbv_pkg::*;

  localparam hbv_cfg_t Cfg = `HBV_CSR_CFG;
  localparam logic HasBatch = hbv_has_batch(Cfg);
  localparam int unsigned NC = NUM_CLIENTS;

  // REGISTER OFFSETS
  localparam logic [11:0] ID = 12'h000, BUILD = 12'h004, CTRL = 12'h008, STATUS = 12'h00c;
  localparam logic [11:0] SQ_BASE_LO = 12'h010, SQ_BASE_HI = 12'h014, SQ_HEAD = 12'h018;
  localparam logic [11:0] SQ_TAIL = 12'h01c, CQ_BASE_LO = 12'h020, CQ_BASE_HI = 12'h024;
  localparam logic [11:0] CQ_TAIL = 12'h028, CQ_HEAD = 12'h02c, ABORT = 12'h030;
  localparam logic [11:0] RESTART = 12'h034, IRQ_STATUS = 12'h040, IRQ_ENABLE = 12'h044;
  localparam logic [11:0] IRQ_COALESCE = 12'h048, STICKY = 12'h050, ERRLOG = 12'h060;
  localparam logic [11:0] ERRLOG_COUNT = 12'h064, CONST_CTRL = 12'h080, CONST_INDEX = 12'h084;
  localparam logic [11:0] CONST_DATA = 12'h088, DST_STAGE_LEN = 12'h090;
  localparam logic [11:0] DST_STAGE_DATA = 12'h094, DST_COMMIT = 12'h098, DST_VALID = 12'h09c;
  localparam logic [11:0] PERF_CYCLES = 12'h0c0, PERF_MUL = 12'h0c8, PERF_LIN = 12'h0d0;
  localparam logic [11:0] PERF_COMPLETIONS = 12'h0d8;
  localparam logic [11:0] DRBG_SEED0 = 12'h100, DRBG_CTRL = 12'h130, DRBG_STATUS = 12'h134;
  localparam logic [11:0] DRBG_INTERVAL = 12'h138;

  localparam logic [63:0] SqBase = 64'h0000_0012_3456_7000;
  localparam logic [63:0] CqBase = 64'h0000_0012_3460_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // HOST REGISTER PORT
  logic [11:0] awaddr, araddr;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  // BLOCK SIGNALS
  logic                               rd_req_valid;
  logic                               rd_req_ready;
  hbv_rd_req_t                        rd_req;
  logic                               wr_req_valid;
  logic                               wr_req_ready;
  hbv_wr_req_t                        wr_req;
  logic                               wr_beat_valid;
  logic                               wr_beat_ready;
  hbv_wr_beat_t                       wr_beat;
  logic                               drain;
  logic                               bus_idle;
  logic                               head_valid;
  logic                               desc_valid;
  logic                               desc_ready;
  logic                               desc_drop;
  logic                               stage_busy;
  logic                               head_rejected;
  hbv_desc_t                          desc;
  logic             [ RING_IDX_W-1:0] desc_index;
  logic                               cpl_valid;
  logic                               cpl_ready;
  hbv_cpl_t                           cpl;
  logic                               abort_valid;
  logic             [      TAG_W-1:0] abort_tag;
  logic                               jobs_busy;
  logic                               const_locked;
  logic             [CONST_PARTS-1:0] const_complete;
  logic             [  DST_SLOTS-1:0] dst_valid;
  logic                               log_valid;
  logic             [            7:0] log_code;
  logic             [           23:0] log_info;
  logic                               const_wr_valid;
  hbv_const_wr_t                      const_wr;
  logic             [DST_SLOTS*8-1:0] dst_len;
  logic                               dst_rd_en;
  logic             [ DST_SLOT_W-1:0] dst_rd_slot;
  logic             [            5:0] dst_rd_word;
  logic             [           31:0] dst_rd_data;
  logic                               perf_mul;
  logic                               perf_lin;
  logic                               irq;
  logic                               drbg_cmd_valid;
  hbv_drbg_cmd_t                      drbg_cmd;
  logic             [           31:0] drbg_interval;
  hbv_drbg_status_t                   drbg_status;
  logic                               drbg_event_valid;
  hbv_drbg_event_e                    drbg_event;
  logic                               drbg_seeded;
  logic                               admission_busy;

  // DMA PORTS
  logic [NC-1:0] dma_rd_req_valid, dma_rd_req_ready, dma_rd_beat_valid, dma_rd_credit;
  hbv_rd_req_t  dma_rd_req [NC];
  hbv_rd_beat_t dma_rd_beat[NC];
  logic [NC-1:0] dma_wr_req_valid, dma_wr_req_ready, dma_wr_beat_valid, dma_wr_beat_ready;
  hbv_wr_req_t           dma_wr_req       [NC];
  hbv_wr_beat_t          dma_wr_beat      [NC];
  logic         [NC-1:0] dma_wr_rsp_valid;
  hbv_wr_rsp_t           dma_wr_rsp;
  logic                  rd_credit;

  // SECOND WRITER
  // A long write on the parser's port holds the write path, so that a completion write waits
  // for its request to be taken.
  logic                  bulk_req_valid = 1'b0;
  hbv_wr_req_t           bulk_req = '0;
  logic                  bulk_beat_valid = 1'b0;
  hbv_wr_beat_t          bulk_beat = '0;
  logic         [   7:0] bulk_data[$];
  int unsigned           bulk_sent = 0;
  int unsigned           bulk_responses = 0;
  logic                  bulk_error = 1'b0;
  int unsigned           ring_write_waits = 0;  // cycles a completion write request waited

  // RING TRANSFER GATE
  // With beat_gate or response_gate set, the ring's read beats or write responses wait in the
  // testbench and go on one per cycle as a test case lets them: beats_let and responses_let
  // count those allowed, and a beat or response marked for a restart goes on in the cycle the
  // register block passes that RESTART to the ring.
  logic                  beat_gate = 1'b0;
  logic                  response_gate = 1'b0;
  int unsigned           beats_let = 0;
  int unsigned           responses_let = 0;
  logic                  beat_on_sq_restart = 1'b0;
  logic                  response_on_cq_restart = 1'b0;
  hbv_rd_beat_t          beats_held[$];
  hbv_wr_rsp_t           responses_held[$];
  logic                  gate_beat_valid = 1'b0;
  hbv_rd_beat_t          gate_beat = '0;
  logic                  gate_rsp_valid = 1'b0;
  hbv_wr_rsp_t           gate_rsp = '0;
  logic                  ring_beat_valid;
  hbv_rd_beat_t          ring_beat;
  logic                  ring_rsp_valid;
  hbv_wr_rsp_t           ring_rsp;

  // ADMISSION STAGE
  logic                  stage_held = 1'b0;  // a head taken, stage not yet freed
  logic                  stage_whole = 1'b0;
  logic                  stage_head_bad = 1'b0;

  logic [AXI_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [AXI_ADDR_W-1:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic m_awvalid, m_awready, m_wlast, m_wvalid, m_wready, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rlast, m_rvalid, m_rready;
  logic [AXI_DATA_W-1:0] m_wdata, m_rdata;
  logic [AXI_STRB_W-1:0] m_wstrb;

  hbv_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axil_awaddr     (awaddr),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_bresp      (bresp),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (ring_beat_valid),
      .rd_beat_i         (ring_beat),
      .rd_credit_o       (rd_credit),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_rsp_valid_i    (ring_rsp_valid),
      .wr_rsp_i          (ring_rsp),
      .drain_o           (drain),
      .bus_idle_i        (bus_idle),
      .head_valid_o      (head_valid),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready),
      .desc_drop_o       (desc_drop),
      .desc_o            (desc),
      .desc_index_o      (desc_index),
      .stage_busy_i      (stage_busy),
      .head_rejected_i   (head_rejected),
      .cpl_valid_i       (cpl_valid),
      .cpl_ready_o       (cpl_ready),
      .cpl_i             (cpl),
      .abort_valid_o     (abort_valid),
      .abort_tag_o       (abort_tag),
      .jobs_busy_i       (jobs_busy || admission_busy || stage_held),
      .const_locked_o    (const_locked),
      .const_complete_o  (const_complete),
      .dst_valid_o       (dst_valid),
      .log_valid_i       (log_valid),
      .log_code_i        (log_code),
      .log_info_i        (log_info),
      .const_wr_valid_o  (const_wr_valid),
      .const_wr_o        (const_wr),
      .dst_len_o         (dst_len),
      .dst_rd_en_i       (dst_rd_en),
      .dst_rd_slot_i     (dst_rd_slot),
      .dst_rd_word_i     (dst_rd_word),
      .dst_rd_data_o     (dst_rd_data),
      .perf_mul_issue_i  (perf_mul),
      .perf_lin_issue_i  (perf_lin),
      .drbg_cmd_valid_o  (drbg_cmd_valid),
      .drbg_cmd_o        (drbg_cmd),
      .drbg_interval_o   (drbg_interval),
      .drbg_status_i     (drbg_status),
      .drbg_event_valid_i(drbg_event_valid),
      .drbg_event_i      (drbg_event),
      .drbg_seeded_o     (drbg_seeded),
      .irq_o             (irq)
  );

  always @(posedge clk) begin
    if (rst_n && beat_gate && dma_rd_beat_valid[CLIENT_RING])
      beats_held.push_back(dma_rd_beat[CLIENT_RING]);
    if (rst_n && response_gate && dma_wr_rsp_valid[CLIENT_RING])
      responses_held.push_back(dma_wr_rsp);
  end

  always @(negedge clk) begin
    gate_beat_valid = 1'b0;
    gate_rsp_valid  = 1'b0;
    if (beats_held.size() != 0 &&
        (beats_let != 0 || (beat_on_sq_restart && u_csr.sq_restart))) begin
      gate_beat       = beats_held.pop_front();
      gate_beat_valid = 1'b1;
      if (beats_let != 0) beats_let--;
      else beat_on_sq_restart = 1'b0;
    end
    if (responses_held.size() != 0 &&
        (responses_let != 0 || (response_on_cq_restart && u_csr.cq_restart))) begin
      gate_rsp       = responses_held.pop_front();
      gate_rsp_valid = 1'b1;
      if (responses_let != 0) responses_let--;
      else response_on_cq_restart = 1'b0;
    end
  end

  assign ring_beat_valid = beat_gate ? gate_beat_valid : dma_rd_beat_valid[CLIENT_RING];
  assign ring_beat       = beat_gate ? gate_beat : dma_rd_beat[CLIENT_RING];
  assign ring_rsp_valid  = response_gate ? gate_rsp_valid : dma_wr_rsp_valid[CLIENT_RING];
  assign ring_rsp        = response_gate ? gate_rsp : dma_wr_rsp;

  task automatic wait_entry_held();
    while (beats_held.size() < 4) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic let_beats(int unsigned n);
    beats_let = n;
    while (beats_let != 0) @(posedge clk);
  endtask

  always_comb begin
    dma_rd_req_valid               = '0;
    dma_rd_req_valid[CLIENT_RING]  = rd_req_valid;
    rd_req_ready                   = dma_rd_req_ready[CLIENT_RING];
    dma_rd_credit                  = '0;
    dma_rd_credit[CLIENT_RING]     = rd_credit;
    dma_wr_req_valid                = '0;
    dma_wr_req_valid[CLIENT_RING]   = wr_req_valid;
    dma_wr_req_valid[CLIENT_PARSE]  = bulk_req_valid;
    wr_req_ready                    = dma_wr_req_ready[CLIENT_RING];
    dma_wr_beat_valid               = '0;
    dma_wr_beat_valid[CLIENT_RING]  = wr_beat_valid;
    dma_wr_beat_valid[CLIENT_PARSE] = bulk_beat_valid;
    wr_beat_ready                   = dma_wr_beat_ready[CLIENT_RING];
    for (int unsigned c = 0; c < NC; c++) begin
      dma_rd_req[c]  = (c == 0) ? rd_req : '0;
      dma_wr_req[c]  = (c == 0) ? wr_req : (c == 1) ? bulk_req : '0;
      dma_wr_beat[c] = (c == 0) ? wr_beat : (c == 1) ? bulk_beat : '0;
    end
  end

  hbv_dma u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .drain_i        (drain),
      .rd_req_valid_i (dma_rd_req_valid),
      .rd_req_ready_o (dma_rd_req_ready),
      .rd_req_i       (dma_rd_req),
      .rd_beat_valid_o(dma_rd_beat_valid),
      .rd_beat_o      (dma_rd_beat),
      .rd_credit_i    (dma_rd_credit),
      .wr_req_valid_i (dma_wr_req_valid),
      .wr_req_ready_o (dma_wr_req_ready),
      .wr_req_i       (dma_wr_req),
      .wr_beat_valid_i(dma_wr_beat_valid),
      .wr_beat_ready_o(dma_wr_beat_ready),
      .wr_beat_i      (dma_wr_beat),
      .wr_rsp_valid_o (dma_wr_rsp_valid),
      .wr_rsp_o       (dma_wr_rsp),
      .fail_valid_o   (),
      .fail_o         (),
      .budget_valid_i (1'b0),
      .budget_ctx_i   ('0),
      .budget_bytes_i ('0),
      .flush_valid_i  (1'b0),
      .flush_ctx_i    ('0),
      .idle_o         (),
      .bus_idle_o     (bus_idle),
      .m_axi_awid     (m_awid),
      .m_axi_awaddr   (m_awaddr),
      .m_axi_awlen    (m_awlen),
      .m_axi_awsize   (m_awsize),
      .m_axi_awburst  (m_awburst),
      .m_axi_awvalid  (m_awvalid),
      .m_axi_awready  (m_awready),
      .m_axi_wdata    (m_wdata),
      .m_axi_wstrb    (m_wstrb),
      .m_axi_wlast    (m_wlast),
      .m_axi_wvalid   (m_wvalid),
      .m_axi_wready   (m_wready),
      .m_axi_bid      (m_bid),
      .m_axi_bresp    (m_bresp),
      .m_axi_bvalid   (m_bvalid),
      .m_axi_bready   (m_bready),
      .m_axi_arid     (m_arid),
      .m_axi_araddr   (m_araddr),
      .m_axi_arlen    (m_arlen),
      .m_axi_arsize   (m_arsize),
      .m_axi_arburst  (m_arburst),
      .m_axi_arvalid  (m_arvalid),
      .m_axi_arready  (m_arready),
      .m_axi_rid      (m_rid),
      .m_axi_rdata    (m_rdata),
      .m_axi_rresp    (m_rresp),
      .m_axi_rlast    (m_rlast),
      .m_axi_rvalid   (m_rvalid),
      .m_axi_rready   (m_rready)
  );

  axi_mem_model u_mem (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (m_awsize),
      .awburst(m_awburst),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (m_arsize),
      .arburst(m_arburst),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

  int unsigned errors = 0;

  function automatic void error(string what);
    errors++;
    $display("%0t ERROR %s", $time, what);
  endfunction

  // HOST TASKS
  // One process performs every register access, and the test steps queue their accesses to it.
  // This keeps a single copy of the bus sequences in the simulator build.
  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
  } reg_op_t;

  reg_op_t            reg_ops        [$];
  logic        [31:0] reg_results    [$];
  int unsigned        reg_issued = 0;
  int unsigned        reg_done = 0;

  task automatic reg_access(logic write, logic [11:0] addr, logic [31:0] data,
                            output logic [31:0] result);
    int unsigned ticket;
    ticket = reg_issued++;
    reg_ops.push_back('{write: write, addr: addr, data: data});
    while (reg_done <= ticket) @(posedge clk);
    result = reg_results.pop_front();
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    reg_access(1'b0, addr, '0, data);
  endtask

  initial begin
    forever begin
      reg_op_t op;
      logic [31:0] result;
      while (reg_ops.size() == 0) @(posedge clk);
      op = reg_ops.pop_front();
      result = '0;
      if (op.write) axil_write(op.addr, op.data);
      else axil_read(op.addr, result);
      reg_results.push_back(result);
      reg_done++;
    end
  end

  // Address and data go out in a random order with random gaps.
  task automatic axil_write(logic [11:0] addr, logic [31:0] data);
    int unsigned aw_delay = $urandom_range(2);
    int unsigned w_delay = $urandom_range(2);
    int unsigned n = 0;
    logic aw_done = 1'b0;
    logic w_done = 1'b0;
    while (!aw_done || !w_done) begin
      awvalid <= !aw_done && (aw_delay == 0);
      wvalid  <= !w_done && (w_delay == 0);
      awaddr  <= addr;
      wdata   <= data;
      wstrb   <= 4'hf;
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      if (aw_delay != 0) aw_delay--;
      if (w_delay != 0) w_delay--;
      if (++n == 5000) begin
        error($sformatf("write of %h not accepted", addr));
        break;
      end
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    if (bresp != AXI_RESP_OKAY) error("write response");
    bready <= 1'b0;
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    if (rresp != AXI_RESP_OKAY) error("read response");
    rready <= 1'b0;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value)
      error($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // MEMORY FAULTS
  function automatic logic [63:0] sq_beat(int unsigned index, int unsigned beat);
    return SqBase + 64'(64 * (index % 256) + 16 * beat);
  endfunction

  function automatic logic [63:0] cq_entry(int unsigned index);
    return CqBase + 64'(16 * (index % 256));
  endfunction

  // An error response on the 16 bytes at addr
  function automatic void fail_beat(logic [63:0] addr, logic [1:0] resp);
    u_mem.store.windows.push_back('{lo: addr, hi: addr + 16, resp: resp});
  endfunction

  // The faults cleared and the submission queue restarted, then n descriptors run
  task automatic restart_fetch(int unsigned n);
    u_mem.store.windows.delete();
    reg_write(RESTART, 32'h1);
    run_jobs(n);
    expect_reg(STATUS, 32'h11, "running after restart");
  endtask

  // JOB TABLE MODEL
  typedef struct {
    logic [RING_IDX_W-1:0] index;
    hbv_desc_t             desc;
  } taken_t;

  taken_t                    taken                [$];
  hbv_cpl_t                  cpl_queue            [$];
  int unsigned               desc_accept_pct = 50;
  int unsigned               const_writes = 0;
  hbv_const_wr_t             const_seen           [$];
  int unsigned               aborts = 0;
  logic          [TAG_W-1:0] last_abort_tag;

  logic                      desc_manual = 1'b0;  // a test case drives desc_ready itself

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_valid && desc_ready) taken.push_back('{index: desc_index, desc: desc});
      if (!desc_manual) desc_ready <= $urandom_range(99) < desc_accept_pct;
      if (cpl_valid && cpl_ready) void'(cpl_queue.pop_front());
      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= cpl_queue.size() != 0;
        if (cpl_queue.size() != 0) cpl <= cpl_queue[0];
      end
      if (const_wr_valid) const_seen.push_back(const_wr);
      if (abort_valid) begin
        aborts++;
        last_abort_tag = abort_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (bulk_req_valid && dma_wr_req_ready[CLIENT_PARSE]) bulk_req_valid <= 1'b0;
      if (bulk_beat_valid && dma_wr_beat_ready[CLIENT_PARSE]) bulk_sent = bulk_sent + 16;
      if (!bulk_beat_valid || dma_wr_beat_ready[CLIENT_PARSE]) begin
        bulk_beat_valid <= bulk_sent < bulk_data.size();
        for (int unsigned b = 0; b < 16; b++) begin
          bulk_beat.data[8*b+:8] <= (bulk_sent + b < bulk_data.size()) ?
              bulk_data[bulk_sent+b] : 8'h00;
        end
        bulk_beat.last <= bulk_sent + 16 >= bulk_data.size();
      end
      if (dma_wr_rsp_valid[CLIENT_PARSE]) begin
        bulk_responses++;
        if (dma_wr_rsp.err) bulk_error = 1'b1;
      end
      if (wr_req_valid && !wr_req_ready) ring_write_waits++;
    end
  end

  // DESCRIPTORS AND COMPLETIONS IN HOST MEMORY
  hbv_desc_t ring_desc[RING_ENTRIES];
  int unsigned cpl_count[RING_ENTRIES];
  logic [7:0] sq_tail = 0;
  logic [7:0] cq_head = 0;

  function automatic hbv_desc_t random_desc();
    logic [511:0] bits;
    for (int unsigned i = 0; i < 16; i++) bits[32*i+:32] = $urandom;
    return hbv_desc_t'(bits);
  endfunction

  task automatic post(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      logic [511:0] bits;
      ring_desc[sq_tail] = random_desc();
      bits = ring_desc[sq_tail];
      for (int unsigned b = 0; b < DESC_BYTES; b++) begin
        u_mem.poke(SqBase + 64'(64 * sq_tail + b), bits[8*b+:8]);
      end
      sq_tail++;
    end
    reg_write(SQ_TAIL, 32'(sq_tail));
  endtask

  // Completes the taken descriptors in a shuffled order and checks each as it is taken.
  task automatic complete_taken(logic [7:0] status);
    taken.shuffle();
    while (taken.size() != 0) begin
      taken_t   t;
      hbv_cpl_t c;
      t = taken.pop_front();
      if (t.desc != ring_desc[t.index]) error($sformatf("descriptor %0d differs", t.index));
      c            = '0;
      c.tag        = t.desc.tag;
      c.status     = status;
      c.ring_index = t.index;
      cpl_queue.push_back(c);
    end
  endtask

  // Reads new completions from the ring, checks them and frees their entries.
  task automatic drain_completions(int unsigned expected);
    logic [31:0] tail;
    int unsigned got = 0;
    int unsigned n = 0;
    while (got < expected) begin
      reg_read(CQ_TAIL, tail);
      while (cq_head != tail[7:0]) begin
        logic [127:0] bits;
        hbv_cpl_t c;
        for (int unsigned b = 0; b < CPL_BYTES; b++)
        bits[8*b+:8] = u_mem.peek(CqBase + 64'(16 * cq_head + b));
        c = hbv_cpl_t'(bits);
        cpl_count[c.ring_index]++;
        if (c.tag != ring_desc[c.ring_index].tag) error($sformatf("completion %0d tag", cq_head));
        cq_head++;
        got++;
      end
      reg_write(CQ_HEAD, 32'(cq_head));
      if (++n == 2000) begin
        error($sformatf("%0d of %0d completions", got, expected));
        return;
      end
      cycles(10);
    end
  endtask

  task automatic run_jobs(int unsigned n);
    int unsigned k = 0;
    while (taken.size() < n) begin
      @(posedge clk);
      if (++k == 20000) begin
        error($sformatf("%0d of %0d descriptors taken", taken.size(), n));
        return;
      end
    end
    complete_taken(8'(ST_OK));
    drain_completions(n);
  endtask

  function automatic logic exactly_once(int unsigned first, int unsigned count);
    for (int unsigned i = first; i < first + count; i++) begin
      if (cpl_count[i%RING_ENTRIES] != 1) begin
        $display("ring entry %0d has %0d completions", i % RING_ENTRIES, cpl_count[i%RING_ENTRIES]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // TESTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  // CASE WATCHDOG
  // Each case is armed with a cycle limit of about three times its cycles on seed 1.
  longint unsigned cycle_count = 0;
  longint unsigned case_start = 0;
  longint unsigned case_limit = 0;
  string           case_name = "";

  always @(posedge clk) begin
    cycle_count++;
    if (case_limit != 0 && cycle_count - case_start > case_limit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: %s ran past %0d cycles", case_name, case_limit);
    end
  end

  task automatic arm_watchdog(string name, longint unsigned limit);
    case_name  = name;
    case_start = cycle_count;
    case_limit = limit;
  endtask

  task automatic report(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s (%0d cycles)", name, cycle_count - case_start);
    end else begin
      failed++;
      $display("FAIL %s (%0d cycles)", name, cycle_count - case_start);
    end
  endtask

  // ADMISSION STAGE MODEL
  // The stage takes a head, waits for the rest of a passed head and is freed some
  // cycles after that rest is taken, or at the drop of its entry. A rejected head gets its
  // completion (INVALID) at once. stage_keep holds a whole descriptor in the stage.
  logic                  reject_heads = 1'b0;
  int                    reject_index = -1;  // ring index of the one head to reject
  logic                  stage_keep = 1'b0;
  int unsigned           heads = 0;
  int unsigned           drops = 0;
  int unsigned           rests = 0;
  longint unsigned       head_cycle = 0;
  longint unsigned       last_head_cycle = 0;
  longint unsigned       first_beat_cycle = 0;
  longint unsigned       last_drop_cycle = 0;

  assign stage_busy    = stage_held;
  assign head_rejected = stage_held && stage_head_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_held     <= 1'b0;
      stage_whole    <= 1'b0;
      stage_head_bad <= 1'b0;
    end else begin
      if (ring_beat_valid && u_csr.u_ring.fetch_beat_q == '0) first_beat_cycle = cycle_count;
      if (head_valid) begin
        logic reject;
        reject = reject_heads || int'(desc_index) == reject_index;
        heads++;
        last_head_cycle = cycle_count;
        if (stage_held) error("head given to a taken stage");
        if (desc[AXI_DATA_W-1:0] != ring_desc[desc_index][AXI_DATA_W-1:0])
          error($sformatf("head of entry %0d differs", desc_index));
        stage_held     <= 1'b1;
        stage_whole    <= 1'b0;
        stage_head_bad <= reject;
        if (reject) begin
          hbv_cpl_t c;
          c            = '0;
          c.tag        = ring_desc[desc_index].tag;
          c.status     = 8'(ST_INVALID);
          c.ring_index = desc_index;
          cpl_queue.push_back(c);
        end
      end
      if (desc_valid && (!stage_held || stage_whole || stage_head_bad))
        error("descriptor offered without a passed head in the stage");
      if (desc_valid && desc_ready) begin
        stage_whole <= 1'b1;
        rests++;
      end
      if (desc_drop) begin
        drops++;
        last_drop_cycle = cycle_count;
        if (!stage_held || stage_whole) error("drop without a head in the stage");
        stage_held <= 1'b0;
      end
      if (stage_whole && !stage_keep && $urandom_range(99) < desc_accept_pct) begin
        stage_held  <= 1'b0;
        stage_whole <= 1'b0;
      end
    end
  end

  task automatic clear_events();
    logic [31:0] count;
    logic [31:0] entry;
    reg_read(ERRLOG_COUNT, count);
    repeat (count) reg_read(ERRLOG, entry);
    reg_write(STICKY, '1);
    reg_write(IRQ_STATUS, '1);
  endtask

  task automatic expect_log(logic [6:0] code, logic [23:0] info, string what);
    logic [31:0] entry;
    reg_read(ERRLOG, entry);
    if (entry !== {1'b1, code, info})
      error($sformatf("%s: log entry %h, expected code %0d info %0h", what, entry, code, info));
  endtask

  function automatic logic mapped(logic [11:0] addr);
    if (addr <= RESTART) return 1'b1;
    if (addr >= PERF_CYCLES && addr <= PERF_COMPLETIONS + 12'h4) return 1'b1;
    return addr inside {IRQ_STATUS, IRQ_ENABLE, IRQ_COALESCE, STICKY, ERRLOG, ERRLOG_COUNT,
                        CONST_CTRL, CONST_INDEX, CONST_DATA, DST_STAGE_LEN, DST_STAGE_DATA,
                        DST_COMMIT, DST_VALID};
  endfunction

  task automatic test_registers();
    int unsigned e = errors;
    logic [31:0] build_value;
    logic [11:0] read_only[8] = '{
        ID,
        BUILD,
        STATUS,
        SQ_HEAD,
        CQ_TAIL,
        DST_VALID,
        ERRLOG_COUNT,
        PERF_CYCLES
    };
    expect_reg(ID, 32'h4842_4c53, "ID");
    expect_reg(BUILD, {8'd1, 8'd2, 6'd0, Cfg.has_g1, Cfg.has_pairing, 8'd16}, "BUILD");
    reg_read(BUILD, build_value);
    if (build_value[31:24] != 8'd1 || build_value[23:16] != 8'd2)
      error($sformatf(
            "BUILD gives version %0d.%0d, expected 1.2", build_value[31:24], build_value[23:16]));
    expect_reg(STATUS, 32'h11, "STATUS after reset");
    expect_reg(IRQ_COALESCE, 32'h1, "IRQ_COALESCE after reset");
    expect_reg(CTRL, 32'h0, "CTRL after reset");
    expect_reg(STICKY, 32'h0, "STICKY after reset");
    expect_reg(ERRLOG_COUNT, 32'h0, "ERRLOG_COUNT after reset");
    expect_reg(IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    reg_write(SQ_BASE_LO, 32'hdead_beef);
    reg_write(SQ_BASE_HI, 32'h1234_5678);
    reg_write(CQ_BASE_LO, 32'hdead_beef);
    reg_write(CQ_BASE_HI, 32'h8765_4321);
    reg_write(IRQ_COALESCE, 32'hffff_ffff);
    reg_write(IRQ_ENABLE, 32'hffff_ffff);
    reg_write(DST_STAGE_LEN, 32'hffff_ff25);
    reg_write(CONST_INDEX, 32'hffff_ffc1);
    expect_reg(SQ_BASE_LO, 32'hdead_bec0, "SQ_BASE_LO alignment");
    expect_reg(SQ_BASE_HI, 32'h1234_5678, "SQ_BASE_HI");
    expect_reg(CQ_BASE_LO, 32'hdead_bee0, "CQ_BASE_LO alignment");
    expect_reg(CQ_BASE_HI, 32'h8765_4321, "CQ_BASE_HI");
    expect_reg(IRQ_COALESCE, 32'hffff_00ff, "IRQ_COALESCE fields");
    expect_reg(IRQ_ENABLE, 32'h3, "IRQ_ENABLE fields");
    expect_reg(DST_STAGE_LEN, 32'h25, "DST_STAGE_LEN");
    expect_reg(CONST_INDEX, 32'hc1, "CONST_INDEX");
    for (int unsigned i = 0; i < 8; i++) begin
      logic [11:0] a;
      logic [31:0] old_value;
      logic [31:0] new_value;
      a = read_only[i];
      reg_read(a, old_value);
      reg_write(a, 32'h5a5a_5a5a);
      reg_read(a, new_value);
      if (a != PERF_CYCLES && new_value != old_value)
        error($sformatf("read-only %h was written", a));
    end
    for (int unsigned a = 'h100; a < 'h1000; a += 'h1f4) expect_reg(12'(a), 32'h0, "unmapped");
    for (int unsigned a = 0; a < 'h100; a += 4) begin
      if (!mapped(12'(a))) expect_reg(12'(a), 32'h0, "unmapped gap");
    end
    expect_reg(ABORT, 32'h0, "write-only ABORT");
    reg_write(ABORT, 32'h0000_01a7);
    cycles(2);
    if (aborts != 1 || last_abort_tag != 8'ha7) error("abort not passed on");
    reg_write(IRQ_COALESCE, 32'h1);
    reg_write(IRQ_ENABLE, 32'h0);
    reg_write(SQ_BASE_LO, SqBase[31:0]);
    reg_write(SQ_BASE_HI, SqBase[63:32]);
    reg_write(CQ_BASE_LO, CqBase[31:0]);
    reg_write(CQ_BASE_HI, CqBase[63:32]);
    report("register access", e);
  endtask

  task automatic test_constants();
    int unsigned e = errors;
    logic [383:0] value;
    clear_events();
    const_seen.delete();
    for (int unsigned i = 0; i < 12; i++) value[32*i+:32] = $urandom;
    reg_write(CONST_INDEX, 32'd70);
    for (int unsigned i = 0; i < 5; i++) reg_write(CONST_DATA, $urandom);
    reg_write(CONST_INDEX, 32'd71);  // restarts the word count
    for (int unsigned i = 0; i < 12; i++) reg_write(CONST_DATA, value[32*i+:32]);
    cycles(2);
    if (const_seen.size() != 1)
      error($sformatf("%0d constant writes, expected 1", const_seen.size()));
    else if (const_seen[0].index != 8'd71 || const_seen[0].data != value) error("constant entry");
    reg_write(CONST_INDEX, 32'd12);
    for (int unsigned i = 0; i < 12; i++) reg_write(CONST_DATA, value[32*i+:32]);
    cycles(2);
    if (const_seen.size() != 1) error("fixed constant entry overwritten");
    expect_reg(STICKY, 32'h2, "fixed entry refused");
    expect_log(LOG_CONST_WRITE_REFUSED[6:0], 24'd12, "fixed entry refused");
    clear_events();

    expect_reg(CONST_CTRL, 32'h0, "CONST_CTRL after reset");
    reg_write(CONST_CTRL, 32'h1);
    expect_reg(CONST_CTRL, 32'h1, "CONST_CTRL locked");
    expect_reg(STATUS, 32'h19, "locked");
    if (!const_locked) error("lock not exported");
    reg_write(CONST_INDEX, 32'd80);
    for (int unsigned i = 0; i < 12; i++) reg_write(CONST_DATA, value[32*i+:32]);
    cycles(2);
    if (const_seen.size() != 1) error("constant written while locked");
    expect_reg(STICKY, 32'h2, "write while locked");
    expect_reg(ERRLOG_COUNT, 32'd12, "one entry per refused write");
    expect_log(LOG_CONST_WRITE_REFUSED[6:0], 24'd80, "write while locked");
    expect_reg(IRQ_STATUS, 32'h2, "error interrupt");
    clear_events();

    jobs_busy = 1'b1;
    reg_write(CONST_CTRL, 32'h0);
    if (!const_locked) error("unlocked while busy");
    expect_reg(STICKY, 32'h1, "unlock while busy");
    expect_log(LOG_UNLOCK_REFUSED[6:0], 24'd0, "unlock while busy");
    jobs_busy = 1'b0;
    reg_write(CONST_CTRL, 32'h0);
    if (const_locked) error("unlock refused while idle");
    expect_reg(CONST_CTRL, 32'h0, "CONST_CTRL unlocked");
    clear_events();
    report("constant table lock and refusals", e);
  endtask

  // WRITTEN ENTRIES AND PART RECORD
  // The model sets an entry's bit for every twelfth word it writes to an unlocked table.
  bit              written_model[NUM_CONSTS];
  longint unsigned last_word_cycle = 0;
  longint unsigned lock_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && u_csr.const_accepted) last_word_cycle = cycle_count;
    if (rst_n && u_csr.lock_write) lock_cycle = cycle_count;
  end

  task automatic clear_written_model();
    foreach (written_model[i]) written_model[i] = 1'b0;
  endtask

  task automatic write_entry(int unsigned index, int unsigned words);
    reg_write(CONST_INDEX, 32'(index));
    for (int unsigned w = 0; w < words; w++) reg_write(CONST_DATA, $urandom);
    if (words == 12 && index >= CONST_LOADED_BASE && index < NUM_CONSTS) begin
      written_model[index] = 1'b1;
    end
  endtask

  // An entry equal to short_entry gets eleven words only.
  task automatic write_entries(int unsigned first, int unsigned last, int unsigned short_entry);
    for (int unsigned i = first; i <= last; i++) write_entry(i, (i == short_entry) ? 11 : 12);
  endtask

  task automatic check_written(string what);
    for (int unsigned i = CONST_LOADED_BASE; i < NUM_CONSTS; i++) begin
      if (u_csr.written_q[i-CONST_LOADED_BASE] !== written_model[i]) begin
        error($sformatf("%s: written bit of entry %0d is %b", what, i,
                        u_csr.written_q[i-CONST_LOADED_BASE]));
        return;
      end
    end
  endtask

  // CONST_CTRL as {G1_COMPLETE, G2_COMPLETE, LOCK}, also checked on the ports.
  task automatic expect_record(logic [2:0] value, string what);
    expect_reg(CONST_CTRL, 32'(value), what);
    if (const_locked !== value[0] || const_complete[CONST_PART_G2] !== value[1] ||
        const_complete[CONST_PART_G1] !== value[2]) begin
      error($sformatf("%s: lock %b and record %b on the ports", what, const_locked,
                      const_complete));
    end
  endtask

  task automatic lock_expecting(logic g1_complete, logic g2_complete, string what);
    check_written(what);
    reg_write(CONST_CTRL, 32'h1);
    expect_record({g1_complete, g2_complete, 1'b1}, what);
  endtask

  task automatic unlock_table();
    reg_write(CONST_CTRL, 32'h0);
    clear_written_model();
    expect_record(3'b000, "unlocked");
    check_written("unlocked");
  endtask

  // The twelfth word and the lock go out back to back, the lock's address and data presented
  // while the word's response is still pending.
  task automatic last_word_then_lock();
    int unsigned sent = 0;
    int unsigned responses = 0;
    int unsigned n = 0;
    bready  <= 1'b1;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    awaddr  <= CONST_DATA;
    wdata   <= $urandom;
    wstrb   <= 4'hf;
    while (responses < 2) begin
      @(posedge clk);
      if (bvalid && bready) responses++;
      if (awvalid && awready && wvalid && wready) begin
        sent++;
        awaddr  <= CONST_CTRL;
        wdata   <= 32'h1;
        awvalid <= sent < 2;
        wvalid  <= sent < 2;
      end else if (awvalid && (awready || wready)) begin
        error("address and data of one write taken apart");
      end
      if (++n == 100) begin
        error("back-to-back writes not answered");
        break;
      end
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_const_parts();
    int unsigned e = errors;
    int unsigned entry;
    int unsigned refused[$];
    logic [383:0] value;
    logic [31:0] count;
    clear_events();
    clear_written_model();
    check_written("after the unlock of the previous case");

    // nothing written
    lock_expecting(1'b0, 1'b0, "lock with nothing written");
    unlock_table();

    // accepted and refused indices
    const_seen.delete();
    foreach (value[i]) value[i] = 1'($urandom);
    reg_write(CONST_INDEX, 32'd191);
    for (int unsigned w = 0; w < 12; w++) reg_write(CONST_DATA, value[32*w+:32]);
    written_model[191] = 1'b1;
    write_entry(128, 12);
    write_entry(160, 12);
    cycles(2);
    if (const_seen.size() != 3) error($sformatf("%0d writes at 128..191", const_seen.size()));
    else if (const_seen[0].index != 8'd191 || const_seen[0].data != value)
      error("entry 191 written wrong");
    else if (const_seen[1].index != 8'd128 || const_seen[2].index != 8'd160)
      error("entries 128 and 160 written at the wrong index");
    expect_reg(STICKY, 32'h0, "writes at 128..191");
    refused = '{192, 192 + $urandom_range(1, 62), 255, 63, 0};
    foreach (refused[i]) write_entry(refused[i], 12);
    cycles(2);
    if (const_seen.size() != 3) error("entry outside 64..191 written");
    expect_reg(STICKY, 32'h2, "entries outside 64..191");
    reg_read(ERRLOG_COUNT, count);
    if (count != 32'(refused.size())) error($sformatf("%0d refusals logged", count));
    foreach (refused[i]) begin
      expect_log(LOG_CONST_WRITE_REFUSED[6:0], 24'(refused[i]), "entry outside 64..191");
    end
    clear_events();
    lock_expecting(1'b0, 1'b0, "three G1 entries written");
    unlock_table();

    // G2 part alone, a refused unlock, a lock again and an accepted unlock
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, 0);
    lock_expecting(1'b0, 1'b1, "G2 part alone");
    jobs_busy = 1'b1;
    reg_write(CONST_CTRL, 32'h0);
    jobs_busy = 1'b0;
    expect_record(3'b011, "refused unlock keeps the record");
    check_written("refused unlock keeps the written bits");
    expect_reg(STICKY, 32'h1, "refused unlock");
    clear_events();
    reg_write(CONST_CTRL, 32'h1);
    expect_record(3'b011, "second lock");
    unlock_table();
    lock_expecting(1'b0, 1'b0, "lock after the unlock cleared the bits");
    unlock_table();

    // G1 part alone, then both parts with every reserved entry
    write_entries(CONST_G1_FIRST, CONST_G1_LAST, 0);
    lock_expecting(1'b1, 1'b0, "G1 part alone");
    unlock_table();
    write_entries(CONST_LOADED_BASE, NUM_CONSTS - 1, 0);
    lock_expecting(1'b1, 1'b1, "every loaded entry");
    unlock_table();
    write_entries(CONST_G2_LAST + 1, CONST_G1_FIRST - 1, 0);
    write_entries(CONST_G1_LAST + 1, NUM_CONSTS - 1, 0);
    lock_expecting(1'b0, 1'b0, "reserved entries alone");
    unlock_table();

    // one entry of a part short of its last word
    entry = $urandom_range(CONST_G2_FIRST, CONST_G2_LAST);
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, entry);
    write_entries(CONST_G1_FIRST, CONST_G1_LAST, 0);
    lock_expecting(1'b1, 1'b0, $sformatf("G2 entry %0d short", entry));
    unlock_table();
    entry = $urandom_range(CONST_G1_FIRST, CONST_G1_LAST);
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, 0);
    write_entries(CONST_G1_FIRST, CONST_G1_LAST, entry);
    lock_expecting(1'b0, 1'b1, $sformatf("G1 entry %0d short", entry));
    unlock_table();
    write_entries(CONST_G1_FIRST, CONST_G1_LAST - 1, 0);
    write_entry(CONST_G1_LAST, 11);
    lock_expecting(1'b0, 1'b0, "last G1 entry short, then the lock");
    unlock_table();

    // a write of 0 to an unlocked table
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, 0);
    reg_write(CONST_CTRL, 32'h0);
    expect_reg(STICKY, 32'h0, "write of 0 while unlocked");
    lock_expecting(1'b0, 1'b1, "write of 0 while unlocked keeps the bits");
    unlock_table();

    // the lock right behind the twelfth word of the last G1 entry
    write_entries(CONST_G1_FIRST, CONST_G1_LAST - 1, 0);
    write_entry(CONST_G1_LAST, 11);
    last_word_then_lock();
    written_model[CONST_G1_LAST] = 1'b1;
    if (lock_cycle != last_word_cycle + 2) begin
      error($sformatf("lock %0d cycles after the last word, expected 2",
                      lock_cycle - last_word_cycle));
    end
    check_written("lock behind the last word");
    expect_record(3'b101, "lock behind the last word");
    unlock_table();

    // The G2 part stays written for the unlock race.
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, 0);
    expect_reg(STICKY, 32'h0, "no refusal");
    clear_events();
    report("constant table written bits and part record", e);
  endtask

  task automatic test_reset_clears();
    int unsigned e = errors;
    write_entries(CONST_G2_FIRST, CONST_G2_LAST, 0);
    write_entries(CONST_G1_FIRST, CONST_G1_LAST, 0);
    check_written("before reset");
    cycles(2);
    rst_n = 1'b0;
    cycles(3);
    if (const_complete != '0 || const_locked) error("record or lock in reset");
    rst_n = 1'b1;
    clear_written_model();
    check_written("after reset");
    expect_record(3'b000, "after reset");
    lock_expecting(1'b0, 1'b0, "lock after reset");
    report("reset clears the written bits", e);
  endtask

  task automatic test_dst();
    int unsigned e = errors;
    logic [7:0] bytes[64 * 4];
    clear_events();
    for (int unsigned i = 0; i < 256; i++) bytes[i] = 8'($urandom);
    reg_write(DST_STAGE_LEN, 32'd0);
    reg_write(DST_COMMIT, 32'd2);
    expect_reg(STICKY, 32'h4, "commit of length 0");
    expect_log(LOG_DST_COMMIT_REFUSED[6:0], 24'd2, "commit of length 0");
    clear_events();
    reg_write(DST_STAGE_LEN, 32'd43);
    for (int unsigned w = 0; w < 11; w++) begin
      reg_write(DST_STAGE_DATA, {bytes[4*w+3], bytes[4*w+2], bytes[4*w+1], bytes[4*w]});
    end
    jobs_busy = 1'b1;
    reg_write(DST_COMMIT, 32'd3);
    jobs_busy = 1'b0;
    expect_reg(DST_VALID, 32'h0, "commit while busy");
    expect_reg(STICKY, 32'h4, "commit while busy");
    expect_log(LOG_DST_COMMIT_REFUSED[6:0], 24'd3, "commit while busy");
    reg_write(DST_COMMIT, 32'd3);
    expect_reg(DST_VALID, 32'h8, "commit");
    if (dst_len[3*8+:8] != 8'd43) error("DST length");
    for (int unsigned w = 0; w < 11; w++) begin
      @(negedge clk);
      dst_rd_en   = 1'b1;
      dst_rd_slot = 3'd3;
      dst_rd_word = 6'(w);
      @(negedge clk);
      dst_rd_en = 1'b0;
      if (dst_rd_data != {bytes[4*w+3], bytes[4*w+2], bytes[4*w+1], bytes[4*w]}) begin
        error($sformatf("DST word %0d reads %h", w, dst_rd_data));
      end
    end
    reg_write(DST_STAGE_LEN, 32'd4);  // restarts the word count
    reg_write(DST_STAGE_DATA, 32'h0403_0201);
    reg_write(DST_COMMIT, 32'd7);
    expect_reg(DST_VALID, 32'h88, "second commit");
    @(negedge clk);
    dst_rd_en   = 1'b1;
    dst_rd_slot = 3'd7;
    dst_rd_word = 6'd0;
    @(negedge clk);
    dst_rd_en   = 1'b0;
    dst_rd_word = 6'd1;
    @(negedge clk);
    if (dst_rd_data != 32'h0403_0201) error("DST slot 7, or a read without its enable");
    if (dst_len[7*8+:8] != 8'd4 || dst_len[3*8+:8] != 8'd43) error("DST lengths");
    clear_events();
    report("DST staging, commit and refusals", e);
  endtask

  task automatic test_rings();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    clear_events();
    reg_write(IRQ_ENABLE, 32'h1);
    reg_write(CTRL, 32'h1);
    post(40);
    run_jobs(40);
    expect_reg(SQ_HEAD, 32'(sq_tail), "SQ_HEAD");
    expect_reg(SQ_TAIL, 32'(sq_tail), "SQ_TAIL");
    expect_reg(CQ_TAIL, 32'(cq_head), "CQ_TAIL");
    expect_reg(CQ_HEAD, 32'(cq_head), "CQ_HEAD");
    expect_reg(PERF_COMPLETIONS, 32'd40, "PERF_COMPLETIONS");
    expect_reg(PERF_COMPLETIONS + 12'h4, 32'd0, "PERF_COMPLETIONS high");
    if (!exactly_once(first, 40)) error("completion count");
    if (!irq) error("no completion interrupt");
    expect_reg(STICKY, 32'h0, "no errors");
    report("ring fetch and completion", e);
  endtask

  task automatic test_fetch_error();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    clear_events();
    fail_beat(sq_beat(sq_tail + 5, 2), AXI_RESP_SLVERR);
    post(12);
    run_jobs(5);
    cycles(200);
    expect_reg(STATUS, 32'h13, "submission queue stopped");
    expect_reg(SQ_HEAD, 32'((first + 5) % 256), "SQ_HEAD held");
    expect_reg(STICKY, 32'h8, "fetch error sticky");
    expect_log(LOG_SQ_FETCH_ERROR[6:0], 24'((first + 5) % 256), "fetch error");
    expect_reg(IRQ_STATUS, 32'h3, "error interrupt");
    if (taken.size() != 0) error("descriptor passed on after a fetch error");
    reg_write(RESTART, 32'h1);
    cycles(200);
    expect_reg(STATUS, 32'h13, "stopped again on retry");
    restart_fetch(7);
    if (!exactly_once(first, 12)) error("completion count");
    clear_events();
    report("descriptor fetch error and restart", e);
  endtask

  // FIRST BEAT AND FETCH ERRORS
  // A rejected head gets its completion while the rest of its entry is held, and SQ_HEAD passes
  // the entry only once its last beat has arrived. No rest is offered for a rejected head.
  task automatic test_head_rejected_held();
    int unsigned     e = errors;
    int unsigned     first = sq_tail;
    int unsigned     ar_before;
    int unsigned     rests_before;
    logic [31:0]     value;
    clear_events();
    beat_gate    = 1'b1;
    reject_heads = 1'b1;
    rests_before = rests;
    ar_before    = u_mem.ar_count;
    post(2);
    wait_entry_held();
    let_beats(1);
    cycles(2);
    if (last_head_cycle != first_beat_cycle + 1)
      error($sformatf("head %0d cycles after its beat", last_head_cycle - first_beat_cycle));
    cycles(2000);
    expect_reg(CQ_TAIL, 32'(8'(cq_head + 1)), "completion written while the rest is held");
    expect_reg(SQ_HEAD, 32'(first), "SQ_HEAD before the last beat");
    if (u_mem.ar_count != ar_before + 1) error("entry fetched behind a rejected head");
    let_beats(3);
    cycles(20);
    expect_reg(SQ_HEAD, 32'((first + 1) % 256), "SQ_HEAD after the last beat");
    wait_entry_held();
    let_beats(4);
    cycles(20);
    if (rests != rests_before) error("rest of a rejected entry offered as a descriptor");
    reject_heads = 1'b0;
    beat_gate    = 1'b0;
    drain_completions(2);
    expect_reg(SQ_HEAD, 32'((first + 2) % 256), "SQ_HEAD after both entries");
    if (!exactly_once(first, 2)) error("completion count");
    reg_read(STICKY, value);
    if (value != 0) error($sformatf("STICKY %h after rejected heads", value));
    report("rejected head completes while the rest of its entry is held", e);
  endtask

  // While the stage holds a whole descriptor, the ring fetches nothing more.
  task automatic test_fetch_behind_stage();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    int unsigned ar_before;
    stage_keep = 1'b1;
    ar_before  = u_mem.ar_count;
    post(3);
    while (taken.size() < 1) @(posedge clk);
    cycles(500);
    if (u_mem.ar_count != ar_before + 1)
      error($sformatf("%0d entries fetched while the stage holds one", u_mem.ar_count - ar_before));
    expect_reg(SQ_HEAD, 32'((first + 1) % 256), "SQ_HEAD with the stage taken");
    stage_keep = 1'b0;
    run_jobs(3);
    if (!exactly_once(first, 3)) error("completion count");
    report("no fetch while the stage holds a descriptor", e);
  endtask

  // An error on a later beat of a passed head drops the head, and the entry is read again after
  // RESTART[0] and completes once.
  task automatic test_passed_head_dropped();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    int unsigned heads_before;
    int unsigned drops_before;
    clear_events();
    fail_beat(sq_beat(first + 1, 3), AXI_RESP_SLVERR);
    heads_before = heads;
    drops_before = drops;
    post(3);
    while (drops == drops_before) @(posedge clk);
    cycles(200);
    expect_reg(STATUS, 32'h13, "submission queue stopped");
    expect_reg(SQ_HEAD, 32'((first + 1) % 256), "SQ_HEAD held at the failed entry");
    expect_log(LOG_SQ_FETCH_ERROR[6:0], 24'((first + 1) % 256), "fetch error");
    if (heads != heads_before + 2) error($sformatf("%0d heads", heads - heads_before));
    if (stage_held) error("dropped head kept in the stage");
    if (taken.size() != 1) error($sformatf("%0d descriptors taken", taken.size()));
    restart_fetch(3);
    if (heads != heads_before + 4) error("failed entry not read again");
    if (!exactly_once(first, 3)) error("completion count");
    clear_events();
    report("passed head dropped on a later-beat error, then read again", e);
  endtask

  // An error on a later beat of a rejected head keeps its one completion, SQ_HEAD passes it,
  // and the queue stops with the entry's index logged.
  task automatic test_rejected_head_error();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    int unsigned drops_before;
    int unsigned ar_before;
    int unsigned rests_before;
    clear_events();
    fail_beat(sq_beat(first, 2), AXI_RESP_SLVERR);
    reject_index = int'(first % 256);
    drops_before = drops;
    rests_before = rests;
    ar_before    = u_mem.ar_count;
    post(2);
    while (drops == drops_before) @(posedge clk);
    cycles(200);
    expect_reg(STATUS, 32'h13, "submission queue stopped");
    expect_reg(SQ_HEAD, 32'((first + 1) % 256), "SQ_HEAD past the rejected entry");
    expect_reg(STICKY, 32'h8, "fetch error sticky");
    expect_log(LOG_SQ_FETCH_ERROR[6:0], 24'(first % 256), "fetch error");
    expect_reg(CQ_TAIL, 32'(8'(cq_head + 1)), "completion of the rejected head");
    drain_completions(1);
    if (u_mem.ar_count != ar_before + 1) error("entry fetched behind the stopped queue");
    if (rests != rests_before) error("rest of a rejected entry offered");
    reject_index = -1;
    restart_fetch(1);
    if (!exactly_once(first, 2)) error("completion count");
    clear_events();
    report("later-beat error after a rejected head", e);
  endtask

  // A RESTART passed to the ring in the cycle of the error response stops the queue, and a
  // later RESTART starts it again.
  int unsigned sq_restart_hits = 0;
  int unsigned cq_restart_hits = 0;

  always @(posedge clk) begin
    if (rst_n && u_csr.sq_restart && ring_beat_valid && ring_beat.last && u_csr.u_ring.beat_err)
      sq_restart_hits++;
    if (rst_n && u_csr.cq_restart && ring_rsp_valid && ring_rsp.err) cq_restart_hits++;
  end

  task automatic test_restart_races();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    int unsigned hits;
    logic [31:0] value;
    clear_events();

    // submission queue, error on the last beat
    fail_beat(sq_beat(first, 3), AXI_RESP_SLVERR);
    beat_gate = 1'b1;
    post(1);
    wait_entry_held();
    beats_let = 3;
    beat_on_sq_restart = 1'b1;
    hits = sq_restart_hits;
    reg_write(RESTART, 32'h1);
    while (beat_on_sq_restart) @(posedge clk);
    cycles(20);
    if (sq_restart_hits != hits + 1) error("RESTART[0] not in the cycle of the error beat");
    expect_reg(STATUS, 32'h13, "submission queue stopped by the error beat");
    expect_reg(SQ_HEAD, 32'(first % 256), "SQ_HEAD held");
    expect_log(LOG_SQ_FETCH_ERROR[6:0], 24'(first % 256), "fetch error");
    beat_gate = 1'b0;
    u_mem.store.windows.delete();
    cycles(100);
    expect_reg(STATUS, 32'h13, "still stopped");
    reg_write(RESTART, 32'h1);
    run_jobs(1);
    expect_reg(STATUS, 32'h11, "submission queue running after a later RESTART");
    if (!exactly_once(first, 1)) error("completion count");

    // completion queue, error response
    first = sq_tail;
    fail_beat(cq_entry(cq_head), AXI_RESP_DECERR);
    response_gate = 1'b1;
    post(1);
    while (taken.size() < 1) @(posedge clk);
    complete_taken(8'(ST_OK));
    while (responses_held.size() < 1) @(posedge clk);
    @(negedge clk);
    response_on_cq_restart = 1'b1;
    hits = cq_restart_hits;
    reg_write(RESTART, 32'h2);
    while (response_on_cq_restart) @(posedge clk);
    cycles(20);
    if (cq_restart_hits != hits + 1) error("RESTART[1] not in the cycle of the error response");
    expect_reg(STATUS, 32'h14, "completion queue stopped by the error response");
    expect_reg(CQ_TAIL, 32'(cq_head), "CQ_TAIL held");
    expect_log(LOG_CQ_WRITE_ERROR[6:0], 24'(cq_head), "write error");
    response_gate = 1'b0;
    u_mem.store.windows.delete();
    cycles(100);
    reg_read(STATUS, value);
    if (value[2] != 1'b1) error("completion queue running before a later RESTART");
    reg_write(RESTART, 32'h2);
    drain_completions(1);
    expect_reg(STATUS, 32'h11, "completion queue running after a later RESTART");
    if (!exactly_once(first, 1)) error("completion count");
    clear_events();
    report("RESTART in the cycle of an error response", e);
  endtask

  task automatic test_write_error();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    logic [31:0] value;
    clear_events();
    fail_beat(cq_entry(cq_head + 3), AXI_RESP_DECERR);
    post(10);
    while (taken.size() < 10) @(posedge clk);
    complete_taken(8'(ST_OK));
    drain_completions(3);
    cycles(300);
    expect_reg(STATUS, 32'h14, "completion queue stopped");
    expect_reg(CQ_TAIL, 32'(cq_head), "CQ_TAIL held");
    expect_reg(STICKY, 32'h10, "write error sticky");
    expect_log(LOG_CQ_WRITE_ERROR[6:0], 24'(cq_head), "write error");
    reg_write(RESTART, 32'h2);
    cycles(300);
    expect_reg(STATUS, 32'h14, "stopped again on retry");
    reg_read(ERRLOG_COUNT, value);
    if (value != 1) error("retry error not logged");
    u_mem.store.windows.delete();
    reg_write(RESTART, 32'h2);
    drain_completions(7);
    expect_reg(STATUS, 32'h11, "running after restart");
    if (!exactly_once(first, 10)) error("completion count");
    clear_events();
    report("completion write error and restart", e);
  endtask

  task automatic test_full_ring();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    logic [7:0] tail;
    tail = cq_head;
    // Announce four free entries, so that the ring is full after three completions.
    reg_write(CQ_HEAD, 32'(8'(tail + 4)));
    post(8);
    while (taken.size() < 8) @(posedge clk);
    complete_taken(8'(ST_OK));
    cycles(400);
    expect_reg(CQ_TAIL, 32'(8'(tail + 3)), "full ring");
    if (cpl_queue.size() != 5)
      error($sformatf("%0d completions wait, expected 5", cpl_queue.size()));
    if (cpl_ready) error("completion accepted with a full ring");
    drain_completions(8);
    if (!exactly_once(first, 8)) error("completion count");
    report("full completion ring", e);
  endtask

  task automatic test_write_contention();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    int unsigned n = 0;
    logic [63:0] addr = 64'h7_0000;
    post(6);
    while (taken.size() < 6) @(posedge clk);
    bulk_data.delete();
    for (int unsigned i = 0; i < 4096; i++) bulk_data.push_back(8'($urandom));
    bulk_sent = 0;
    bulk_responses = 0;
    ring_write_waits = 0;
    @(posedge clk);
    bulk_req.ctx    <= 4'd2;
    bulk_req.gen    <= 4'd1;
    bulk_req.client <= CLIENT_PARSE;
    bulk_req.addr   <= AXI_ADDR_W'(addr);
    bulk_req.len    <= MSG_LEN_W'(bulk_data.size());
    bulk_req_valid  <= 1'b1;
    cycles(4);
    complete_taken(8'(ST_OK));
    drain_completions(6);
    while (bulk_responses == 0) begin
      @(posedge clk);
      if (++n == 20000) begin
        error("no response to the long write");
        break;
      end
    end
    cycles(20);
    if (bulk_responses != 1) error($sformatf("%0d responses to the long write", bulk_responses));
    if (bulk_error) error("long write answered with an error");
    foreach (bulk_data[i]) begin
      if (u_mem.peek(addr + 64'(i)) != bulk_data[i]) begin
        error($sformatf("long write byte %0d differs", i));
        break;
      end
    end
    if (ring_write_waits == 0) error("no completion write waited for the write path");
    if (!exactly_once(first, 6)) error("completion count");
    bulk_data.delete();
    report("completion writes behind a long write", e);
  endtask

  // The submission ring is filled while fetch is off, then every entry runs, so both rings wrap.
  task automatic test_ring_wrap();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    for (int unsigned i = 0; i < RING_ENTRIES; i++) cpl_count[i] = 0;
    reg_write(CTRL, 32'h0);
    post(RING_ENTRIES - 1);
    expect_reg(SQ_HEAD, 32'(8'(first)), "SQ_HEAD of a full ring");
    expect_reg(SQ_TAIL, 32'(8'(first - 1)), "SQ_TAIL of a full ring");
    reg_write(CTRL, 32'h1);
    run_jobs(RING_ENTRIES - 1);
    expect_reg(SQ_HEAD, 32'(sq_tail), "SQ_HEAD after the wrap");
    expect_reg(CQ_TAIL, 32'(cq_head), "CQ_TAIL after the wrap");
    if (!exactly_once(first, RING_ENTRIES - 1)) error("completion count");
    for (int unsigned i = 0; i < RING_ENTRIES; i++) cpl_count[i] = 0;
    report("full submission ring and both rings wrapping", e);
  endtask

  task automatic test_coalescing();
    int unsigned e = errors;
    int unsigned waited;
    reg_write(IRQ_STATUS, '1);
    reg_write(IRQ_ENABLE, 32'h1);
    reg_write(IRQ_COALESCE, 32'h4);
    post(3);
    run_jobs(3);
    cycles(20);
    if (irq) error("interrupt before the count threshold");
    post(1);
    run_jobs(1);
    cycles(5);
    if (!irq) error("no interrupt at the count threshold");
    reg_write(IRQ_STATUS, 32'h1);
    cycles(2);
    if (irq) error("interrupt not cleared");

    reg_write(IRQ_COALESCE, 32'h0190_0040);  // 400 cycles or 64 completions
    post(1);
    while (taken.size() < 1) @(posedge clk);
    complete_taken(8'(ST_OK));
    while (cpl_queue.size() != 0) @(posedge clk);
    while (!u_csr.cpl_written) @(posedge clk);
    waited = 0;
    while (!irq && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited < 395 || waited > 410) error($sformatf("timer interrupt after %0d cycles", waited));
    drain_completions(1);
    reg_write(IRQ_STATUS, 32'h1);
    reg_write(IRQ_COALESCE, 32'h0);  // threshold 0 acts as 1
    post(1);
    run_jobs(1);
    cycles(5);
    if (!irq) error("threshold 0 does not act as 1");
    reg_write(IRQ_STATUS, '1);
    reg_write(IRQ_COALESCE, 32'h1);
    report("interrupt coalescing by count and timer", e);
  endtask

  task automatic test_errlog();
    int unsigned e = errors;
    clear_events();
    for (int unsigned i = 0; i < 18; i++) begin
      @(negedge clk);
      log_valid = 1'b1;
      log_code  = (i == 3) ? LOG_ABORT_UNKNOWN_TAG : 8'h30 + 8'(i);
      log_info  = 24'h100 + 24'(i);
    end
    @(negedge clk);
    log_valid = 1'b0;
    expect_reg(ERRLOG_COUNT, 32'd16, "log full");
    expect_reg(STICKY, 32'h60, "overflow and unknown tag");
    expect_reg(IRQ_STATUS, 32'h2, "error interrupt");
    for (int unsigned i = 0; i < 16; i++) begin
      expect_log((i == 3) ? LOG_ABORT_UNKNOWN_TAG[6:0] : 7'h30 + 7'(i), 24'h100 + 24'(i),
                 "log order");
    end
    expect_reg(ERRLOG, 32'h0, "empty log");
    reg_write(STICKY, 32'h20);
    expect_reg(STICKY, 32'h40, "write one to clear");
    clear_events();
    report("error log", e);
  endtask

  task automatic test_counters();
    int unsigned e = errors;
    logic [31:0] lo1;
    logic [31:0] lo2;
    logic [31:0] hi;
    for (int unsigned i = 0; i < 30; i++) begin
      @(negedge clk);
      perf_mul = (i % 3) == 0;
      perf_lin = (i % 5) == 0;
    end
    @(negedge clk);
    perf_mul = 1'b0;
    perf_lin = 1'b0;
    expect_reg(PERF_MUL, 32'd10, "multiply issues");
    expect_reg(PERF_LIN, 32'd6, "linear issues");
    reg_read(PERF_CYCLES, lo1);
    reg_read(PERF_CYCLES + 12'h4, hi);
    reg_read(PERF_CYCLES, lo2);
    if (hi != 0 || lo2 <= lo1) error("cycle counter");
    u_csr.counter_q[0] = 64'h0000_0005_ffff_fff0;
    reg_read(PERF_CYCLES, lo1);
    cycles(40);
    reg_read(PERF_CYCLES + 12'h4, hi);
    if (hi != 32'h5) error($sformatf("high word %h not latched at the low read", hi));
    report("performance counters", e);
  endtask

  task automatic test_unlock_race();
    int unsigned e = errors;
    clear_events();
    reg_write(CONST_CTRL, 32'h1);
    expect_record(3'b011, "G2 part locked");
    desc_accept_pct = 0;
    post(1);
    while (!desc_valid) @(posedge clk);
    reg_write(CONST_CTRL, 32'h0);
    if (!const_locked) error("unlocked while a descriptor is on offer");
    expect_record(3'b011, "record kept by the refused unlock");
    reg_write(DST_COMMIT, 32'd1);
    expect_reg(DST_VALID, 32'h88, "commit while a descriptor is on offer");
    expect_reg(STICKY, 32'h5, "refusals");
    desc_accept_pct = 50;
    run_jobs(1);
    reg_write(CONST_CTRL, 32'h0);
    if (const_locked) error("unlock refused after the job");
    expect_record(3'b000, "record cleared by the unlock");
    clear_events();
    report("unlock and commit against admission", e);
  endtask

  task automatic test_drain();
    int unsigned e = errors;
    int unsigned ar_before;
    reg_write(CTRL, 32'h3);
    ar_before = u_mem.ar_count;
    post(2);
    cycles(200);
    if (u_mem.ar_count != ar_before) error("descriptor fetched while draining");
    expect_reg(STATUS, 32'h10, "bus idle while draining");
    reg_write(CTRL, 32'h1);
    run_jobs(2);
    report("drain", e);
  endtask

  // DRBG MODEL
  // INSTANTIATE and RESEED hold BUSY from the cycle after the command for drbg_latency cycles.
  // UNINSTANTIATE takes effect at the next edge and never raises BUSY, so only the register
  // block's own hold refuses a command written right behind it. With drbg_clear_latency above 0
  // it holds BUSY that many cycles instead and clears INSTANTIATED as BUSY falls, as the DRBG
  // itself does after one cycle.
  int unsigned             drbg_latency = 300;
  int unsigned             drbg_clear_latency = 0;
  logic                    drbg_selftest_pass = 1'b1;
  logic                    drbg_busy_force = 1'b0;
  logic                    drbg_all_ones = 1'b0;
  hbv_drbg_status_t        drbg_state;
  hbv_drbg_op_e            drbg_running = DRBG_OP_NONE;
  int unsigned             drbg_countdown = 0;
  hbv_drbg_cmd_t           drbg_seen                   [              $];
  logic             [31:0] seed_words                  [DRBG_SEED_WORDS];
  logic             [31:0] seed_peek                   [DRBG_SEED_WORDS];

  always_comb begin
    drbg_status      = drbg_state;
    drbg_status.busy = drbg_state.busy || drbg_busy_force;
    if (drbg_all_ones) drbg_status = '1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drbg_state <= '0;
      drbg_countdown = 0;
    end else if (drbg_cmd_valid) begin
      drbg_seen.push_back(drbg_cmd);
      if (drbg_cmd.op == DRBG_OP_UNINSTANTIATE && drbg_clear_latency == 0) begin
        drbg_state.instantiated    <= 1'b0;
        drbg_state.reseed_required <= 1'b0;
      end else begin
        drbg_state.busy <= 1'b1;
        drbg_running   = drbg_cmd.op;
        drbg_countdown = (drbg_cmd.op == DRBG_OP_UNINSTANTIATE) ? drbg_clear_latency : drbg_latency;
      end
    end else if (drbg_countdown != 0) begin
      drbg_countdown--;
      if (drbg_countdown == 0) begin
        drbg_state.busy            <= 1'b0;
        drbg_state.reseed_required <= 1'b0;
        if (drbg_running == DRBG_OP_INSTANTIATE) begin
          drbg_state.instantiated    <= drbg_selftest_pass;
          drbg_state.selftest_failed <= !drbg_selftest_pass;
        end
        if (drbg_running == DRBG_OP_UNINSTANTIATE) drbg_state.instantiated <= 1'b0;
      end
    end
  end

  if (HasBatch) begin : g_seed_peek
    assign seed_peek = u_csr.g_drbg.seed_q;
  end else begin : g_no_seed_peek
    always_comb foreach (seed_peek[i]) seed_peek[i] = '0;
  end

  // Cycles of the last command write, descriptor take and command pulse
  longint unsigned ctrl_write_cycle = 0;
  longint unsigned previous_ctrl_write_cycle = 0;
  longint unsigned take_cycle = 0;
  longint unsigned reset_cycle = 0;
  longint unsigned aw_taken_cycle = 0;
  longint unsigned ar_taken_cycle = 0;
  int unsigned     drbg_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && u_csr.write_en && u_csr.write_addr == DRBG_CTRL) begin
      previous_ctrl_write_cycle = ctrl_write_cycle;
      ctrl_write_cycle = cycle_count;
    end
    if (rst_n && desc_valid && desc_ready) take_cycle = cycle_count;
    if (rst_n && head_valid) head_cycle = cycle_count;
    if (rst_n && drbg_cmd_valid) drbg_pulses++;
    if (!rst_n) reset_cycle = cycle_count;
    if (awvalid && awready && wvalid && wready) aw_taken_cycle = cycle_count;
    if (arvalid && arready) ar_taken_cycle = cycle_count;
  end

  // A DRBG event in the same cycle as a descriptor fetch error
  logic        drbg_on_fetch_error = 1'b0;
  int unsigned drbg_fetch_hits = 0;

  always @(negedge clk) begin
    if (drbg_on_fetch_error) begin
      drbg_event_valid = u_csr.fetch_error;
      drbg_event       = DRBG_EVENT_RESEED_REQUIRED;
      if (u_csr.fetch_error) drbg_fetch_hits++;
    end
  end

  task automatic drbg_fire(hbv_drbg_event_e kind);
    @(negedge clk);
    drbg_event_valid = 1'b1;
    drbg_event       = kind;
    @(negedge clk);
    drbg_event_valid = 1'b0;
  endtask

  task automatic write_seeds(logic [DRBG_SEED_WORDS-1:0] which);
    int unsigned order[$];
    for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) if (which[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) reg_write(DRBG_SEED0 + 12'(4 * order[i]), seed_words[order[i]]);
  endtask

  task automatic random_seeds();
    foreach (seed_words[i]) seed_words[i] = $urandom;
  endtask

  // Byte k of the seed string is byte k mod 4 of word k / 4. The entropy input is bytes 0 to 31
  // and the nonce bytes 32 to 47, each with its first byte on top.
  function automatic hbv_drbg_cmd_t expected_cmd(hbv_drbg_op_e op);
    hbv_drbg_cmd_t cmd;
    logic [7:0] string_bytes[48];
    for (int unsigned k = 0; k < 48; k++) string_bytes[k] = seed_words[k/4][8*(k%4)+:8];
    cmd    = '0;
    cmd.op = op;
    for (int unsigned k = 0; k < 32; k++) cmd.entropy[255-8*k-:8] = string_bytes[k];
    for (int unsigned k = 0; k < 16; k++) cmd.nonce[127-8*k-:8] = string_bytes[32+k];
    return cmd;
  endfunction

  // Flags as {SELFTEST_FAILED, RESEED_REQUIRED, BUSY, INSTANTIATED}
  task automatic expect_drbg_status(logic [11:0] written, logic [3:0] flags, string what);
    expect_reg(DRBG_STATUS, {4'd0, written, 12'd0, flags}, what);
  endtask

  task automatic expect_sent(hbv_drbg_op_e op, int unsigned sent_count, string what);
    hbv_drbg_cmd_t wanted;
    wanted = expected_cmd(op);
    cycles(2);
    if (drbg_seen.size() != sent_count + 1) begin
      error($sformatf("%s: %0d commands sent, expected 1", what, drbg_seen.size() - sent_count));
    end else if (drbg_seen[sent_count].op != op || drbg_seen[sent_count].entropy != wanted.entropy ||
                 (op == DRBG_OP_INSTANTIATE && drbg_seen[sent_count].nonce != wanted.nonce)) begin
      error($sformatf(
            "%s: command %0d entropy %h nonce %h",
            what,
            drbg_seen[sent_count].op,
            drbg_seen[sent_count].entropy,
            drbg_seen[sent_count].nonce
            ));
    end
  endtask

  task automatic expect_refused(logic [1:0] command, int unsigned sent_count, string what);
    logic [31:0] irq_status;
    cycles(2);
    if (drbg_seen.size() != sent_count) error($sformatf("%s: command sent", what));
    expect_reg(STICKY, 32'h80, what);
    expect_reg(ERRLOG_COUNT, 32'd1, what);
    expect_log(LOG_DRBG_REFUSED[6:0], 24'(command), what);
    reg_read(IRQ_STATUS, irq_status);
    if (!irq_status[1]) error($sformatf("%s: no error interrupt", what));
    clear_events();
  endtask

  task automatic expect_seeds_cleared(string what);
    foreach (seed_peek[i]) begin
      if (seed_peek[i] != '0) error($sformatf("%s: seed word %0d not cleared", what, i));
    end
  endtask

  task automatic wait_drbg_idle();
    int unsigned n = 0;
    cycles(3);
    while (drbg_status.busy) begin
      @(posedge clk);
      if (++n == 2000) begin
        error("DRBG model stays busy");
        return;
      end
    end
  endtask

  task automatic test_drbg_commands();
    int unsigned e = errors;
    int unsigned sent_count;
    int unsigned missing;
    clear_events();
    drbg_seen.delete();
    expect_drbg_status(12'h000, 4'b0000, "DRBG_STATUS after reset");

    // seed bytes 0x00 to 0x2f, read back as 0
    foreach (seed_words[i]) begin
      seed_words[i] = {8'(4 * i + 3), 8'(4 * i + 2), 8'(4 * i + 1), 8'(4 * i)};
    end
    write_seeds(12'h0a5);
    expect_drbg_status(12'h0a5, 4'b0000, "five words written");
    write_seeds(12'hf5a);
    expect_drbg_status(12'hfff, 4'b0000, "every word written");
    for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) begin
      expect_reg(DRBG_SEED0 + 12'(4 * i), 32'h0, "seed word read");
    end
    expect_reg(DRBG_CTRL, 32'h0, "DRBG_CTRL read");

    // INSTANTIATE takes the words and clears them
    sent_count = drbg_seen.size();
    reg_write(DRBG_CTRL, 32'h1);
    expect_sent(DRBG_OP_INSTANTIATE, sent_count, "INSTANTIATE");
    if (drbg_seen.size() == sent_count + 1 &&
        (drbg_seen[sent_count].entropy != 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f ||
         drbg_seen[sent_count].nonce != 128'h202122232425262728292a2b2c2d2e2f)) begin
      error("seed bytes 0x00 to 0x2f placed wrong");
    end
    expect_drbg_status(12'h000, 4'b0010, "INSTANTIATE running");
    expect_seeds_cleared("INSTANTIATE");
    wait_drbg_idle();
    expect_drbg_status(12'h000, 4'b0001, "instantiated");

    // a word missing
    random_seeds();
    missing = $urandom_range(DRBG_ENTROPY_WORDS - 1);
    write_seeds(~(12'h1 << missing));
    sent_count = drbg_seen.size();
    reg_write(DRBG_CTRL, 32'h1);
    expect_refused(2'd1, sent_count, $sformatf("INSTANTIATE without word %0d", missing));
    reg_write(DRBG_CTRL, 32'hffff_fffe);
    expect_refused(2'd2, sent_count, $sformatf("RESEED without word %0d", missing));
    expect_drbg_status(~(12'h1 << missing), 4'b0001, "refusals keep the words");
    write_seeds(12'h1 << missing);
    missing = DRBG_ENTROPY_WORDS + $urandom_range(DRBG_SEED_WORDS - DRBG_ENTROPY_WORDS - 1);
    reg_write(DRBG_CTRL, 32'h2);
    expect_sent(DRBG_OP_RESEED, sent_count, "RESEED");
    expect_reg(STICKY, 32'h0, "RESEED");
    expect_seeds_cleared("RESEED");
    wait_drbg_idle();

    // the nonce matters to INSTANTIATE alone
    random_seeds();
    write_seeds(~(12'h1 << missing));
    sent_count = drbg_seen.size();
    reg_write(DRBG_CTRL, 32'h1);
    expect_refused(2'd1, sent_count, $sformatf("INSTANTIATE without word %0d", missing));
    reg_write(DRBG_CTRL, 32'h2);
    expect_sent(DRBG_OP_RESEED, sent_count, "RESEED without a nonce word");
    expect_drbg_status(12'h000, 4'b0011, "RESEED clears all twelve words");
    expect_seeds_cleared("RESEED without a nonce word");

    // every command while BUSY
    random_seeds();
    write_seeds('1);
    sent_count = drbg_seen.size();
    for (logic [1:0] command = 1; command != 0; command++) begin
      reg_write(DRBG_CTRL, 32'(command));
      expect_refused(command, sent_count, $sformatf("command %0d while BUSY", command));
    end
    expect_drbg_status(12'hfff, 4'b0011, "refusals while BUSY keep the words");
    wait_drbg_idle();
    drbg_busy_force = 1'b1;
    reg_write(DRBG_CTRL, 32'h3);
    expect_refused(2'd3, sent_count, "UNINSTANTIATE while BUSY");
    drbg_busy_force = 1'b0;

    // command 0
    reg_write(DRBG_CTRL, 32'h0);
    reg_write(DRBG_CTRL, 32'hffff_fffc);
    if (drbg_seen.size() != sent_count) error("command 0 sent");
    expect_reg(STICKY, 32'h0, "command 0");
    expect_reg(ERRLOG_COUNT, 32'h0, "command 0");
    expect_drbg_status(12'hfff, 4'b0001, "command 0 keeps the words");

    // a failed self-test
    drbg_selftest_pass = 1'b0;
    reg_write(DRBG_CTRL, 32'h1);
    expect_sent(DRBG_OP_INSTANTIATE, sent_count, "second INSTANTIATE");
    wait_drbg_idle();
    drbg_selftest_pass = 1'b1;
    expect_drbg_status(12'h000, 4'b1000, "self-test failed");
    write_seeds(12'h0ff);
    sent_count = drbg_seen.size();
    reg_write(DRBG_CTRL, 32'h2);
    expect_refused(2'd2, sent_count, "RESEED while not instantiated");
    write_seeds(12'hf00);
    reg_write(DRBG_CTRL, 32'h1);
    expect_sent(DRBG_OP_INSTANTIATE, sent_count, "INSTANTIATE after a failed self-test");
    wait_drbg_idle();
    expect_drbg_status(12'h000, 4'b0001, "self-test passed");
    expect_reg(STICKY, 32'h0, "no refusal");
    report("DRBG seed words and commands", e);
  endtask

  // Two writes go out back to back, the second's address and data presented while the first's
  // response is still pending, so the second is taken two cycles after the first.
  task automatic back_to_back(logic [11:0] addr, logic [31:0] first, logic [31:0] second);
    int unsigned sent = 0;
    int unsigned responses = 0;
    int unsigned n = 0;
    bready  <= 1'b1;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    awaddr  <= addr;
    wdata   <= first;
    wstrb   <= 4'hf;
    while (responses < 2) begin
      @(posedge clk);
      if (bvalid && bready) responses++;
      if (awvalid && awready && wvalid && wready) begin
        sent++;
        wdata   <= second;
        awvalid <= sent < 2;
        wvalid  <= sent < 2;
      end
      if (++n == 100) begin
        error("back-to-back writes not answered");
        break;
      end
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_drbg_back_to_back();
    int unsigned e = errors;
    int unsigned sent_count;
    clear_events();
    wait_drbg_idle();
    sent_count = drbg_seen.size();
    back_to_back(DRBG_CTRL, 32'h3, 32'h3);
    if (ctrl_write_cycle != previous_ctrl_write_cycle + 2) begin
      error($sformatf(
            "second command %0d cycles after the first, expected 2",
            ctrl_write_cycle - previous_ctrl_write_cycle
            ));
    end
    if (drbg_seen.size() != sent_count + 1 || drbg_seen[sent_count].op != DRBG_OP_UNINSTANTIATE)
      error("first UNINSTANTIATE not sent");
    if (drbg_pulses == 0 || drbg_status.busy) error("DRBG model raised BUSY");
    expect_refused(2'd3, sent_count + 1, "command in the cycle after the previous command");
    expect_drbg_status(12'h000, 4'b0000, "uninstantiated");
    reg_write(DRBG_CTRL, 32'h3);
    cycles(2);
    if (drbg_seen.size() != sent_count + 2) error("later UNINSTANTIATE not sent");
    expect_reg(STICKY, 32'h0, "later UNINSTANTIATE");
    report("DRBG command right behind the previous one", e);
  endtask

  // The UNINSTANTIATE write is taken in the cycle in which a descriptor is taken (lead 0) or in
  // the cycle after (lead 1).
  task automatic uninstantiate_at_take(int unsigned lead);
    int unsigned n = 0;
    @(negedge clk);
    desc_manual = 1'b1;
    desc_ready  = 1'b0;
    post(1);
    while (!desc_valid) begin
      @(negedge clk);
      if (++n == 2000) begin
        error("no descriptor on offer");
        break;
      end
    end
    awaddr  <= DRBG_CTRL;
    wdata   <= 32'h3;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    desc_ready = (lead == 1);
    @(negedge clk);
    if (!(u_csr.aw_held_q && u_csr.w_held_q)) error("UNINSTANTIATE write not taken at once");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    desc_ready = (lead == 0);
    @(negedge clk);
    desc_ready = 1'b0;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready <= 1'b0;
    desc_manual = 1'b0;
    if (ctrl_write_cycle != take_cycle + lead) begin
      error($sformatf(
            "UNINSTANTIATE %0d cycles after the take, expected %0d",
            ctrl_write_cycle - take_cycle,
            lead
            ));
    end
  endtask

  task automatic test_drbg_uninstantiate();
    int unsigned e = errors;
    int unsigned sent_count;
    clear_events();
    random_seeds();
    write_seeds('1);
    reg_write(DRBG_CTRL, 32'h1);
    wait_drbg_idle();
    expect_drbg_status(12'h000, 4'b0001, "instantiated");
    write_seeds(12'h00f);
    sent_count = drbg_seen.size();

    jobs_busy  = 1'b1;
    reg_write(DRBG_CTRL, 32'h3);
    jobs_busy = 1'b0;
    expect_refused(2'd3, sent_count, "UNINSTANTIATE with a job in flight");

    desc_accept_pct = 0;
    post(1);
    while (!desc_valid) @(posedge clk);
    reg_write(DRBG_CTRL, 32'h3);
    expect_refused(2'd3, sent_count, "UNINSTANTIATE with a descriptor waiting for admission");
    desc_accept_pct = 50;
    run_jobs(1);

    uninstantiate_at_take(0);
    expect_refused(2'd3, sent_count, "UNINSTANTIATE in the cycle of an admission");
    uninstantiate_at_take(1);
    expect_refused(2'd3, sent_count, "UNINSTANTIATE in the cycle after an admission");
    complete_taken(8'(ST_OK));
    drain_completions(2);
    expect_drbg_status(12'h00f, 4'b0001, "refused UNINSTANTIATE keeps the words");

    reg_write(DRBG_CTRL, 32'h3);
    cycles(2);
    if (drbg_seen.size() != sent_count + 1 || drbg_seen[sent_count].op != DRBG_OP_UNINSTANTIATE)
      error("UNINSTANTIATE not sent");
    expect_drbg_status(12'h000, 4'b0000, "UNINSTANTIATE clears the words");
    expect_seeds_cleared("UNINSTANTIATE");
    expect_reg(STICKY, 32'h0, "UNINSTANTIATE accepted");
    report("UNINSTANTIATE against jobs and admission", e);
  endtask

  // ADMISSION MODEL
  // While admission_model is set, a taken descriptor is validated in the next cycle against the
  // INSTANTIATED that the block gives admission, as the job table's stage is, and it keeps the
  // table busy from then on.
  logic        admission_model = 1'b0;
  logic        stage_valid;
  int unsigned validations = 0;
  logic        validated_seeded = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !admission_model) begin
      stage_valid    <= 1'b0;
      admission_busy <= 1'b0;
    end else begin
      if (stage_valid) begin
        validations++;
        validated_seeded = drbg_seeded;
      end
      stage_valid <= desc_valid && desc_ready;
      if (desc_valid && desc_ready) admission_busy <= 1'b1;
    end
  end

  // The descriptor's read is held by the memory and let go four cycles after it is issued, and a
  // DRBG_CTRL write of command is put on the bus lead cycles after the issue. The descriptor is
  // taken as soon as it is offered. Offset is the cycle in which the block takes the write less
  // the cycle in which the entry's first beat reaches admission.
  task automatic write_near_take(logic [1:0] command, int unsigned lead, output longint offset);
    int unsigned n = 0;
    int unsigned validated;
    validated = validations;
    u_mem.r_valid_pct = 0;
    @(negedge clk);
    desc_manual     = 1'b1;
    desc_ready      = 1'b1;
    admission_model = 1'b1;
    post(1);
    while (u_mem.reads_out == 0) begin
      @(negedge clk);
      if (++n == 2000) begin
        error("descriptor read not issued");
        break;
      end
    end

    fork
      begin
        repeat (4) @(negedge clk);
        u_mem.r_valid_pct = 100;
      end
    join_none
    repeat (lead) @(negedge clk);
    awaddr  <= DRBG_CTRL;
    wdata   <= 32'(command);
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    @(negedge clk);
    if (!(u_csr.aw_held_q && u_csr.w_held_q)) error("DRBG_CTRL write not taken at once");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready <= 1'b0;

    n = 0;
    while (validations == validated) begin
      @(negedge clk);
      if (++n == 2000) begin
        error("descriptor not validated");
        break;
      end
    end
    desc_ready        = 1'b0;
    desc_manual       = 1'b0;
    u_mem.r_valid_pct = 70;
    offset            = longint'(ctrl_write_cycle) - longint'(head_cycle);
  endtask

  task automatic instantiate_drbg();
    random_seeds();
    write_seeds('1);
    reg_write(DRBG_CTRL, 32'h1);
    wait_drbg_idle();
  endtask

  // Completes the descriptor of write_near_take and leaves the DRBG instantiated.
  task automatic close_near_take(logic uninstantiated);
    complete_taken(uninstantiated ? 8'(ST_NO_SEED) : 8'(ST_OK));
    drain_completions(1);
    admission_model = 1'b0;
    if (uninstantiated) instantiate_drbg();
  endtask

  // An UNINSTANTIATE written before the first beat reaches admission must be accepted and the
  // descriptor validated as uninstantiated (NO_SEED). One written in or after that cycle must be
  // refused and logged, and the descriptor validated as instantiated. The DRBG model clears
  // INSTANTIATED at the edge that takes the command or up to 2 cycles later, and 1 is the DRBG's own
  // timing.
  task automatic test_drbg_uninstantiate_race();
    int unsigned e = errors;
    int unsigned latency_before;
    int unsigned sent_count;
    int unsigned lead;
    longint      offset;
    longint      calibration;
    clear_events();
    latency_before = drbg_latency;
    drbg_latency   = 20;
    instantiate_drbg();

    // lead that puts the write in the cycle of the first beat
    write_near_take(2'd0, 8, calibration);
    close_near_take(1'b0);
    expect_reg(STICKY, 32'h0, "command 0");
    calibration = 8 - calibration;
    if (calibration < 3)
      error($sformatf("a write in the cycle of the first beat has lead %0d", calibration));

    for (int unsigned latency = 0; latency <= 2; latency++) begin
      drbg_clear_latency = latency;
      for (int wanted = -3; wanted <= 3; wanted++) begin
        string what;
        what = $sformatf("UNINSTANTIATE %0d cycles from the first beat, DRBG clear after %0d",
                         wanted, latency);
        expect_drbg_status(12'h000, 4'b0001, {what, ": instantiated before"});
        sent_count = drbg_seen.size();
        lead = int'(calibration + wanted);
        write_near_take(2'd3, lead, offset);
        if (offset != wanted) error($sformatf("%s: write at offset %0d", what, offset));
        cycles(4);
        if (wanted < 0) begin
          if (drbg_seen.size() != sent_count + 1) error({what, ": command not sent"});
          if (validated_seeded) error({what, ": descriptor validated as instantiated"});
          expect_reg(STICKY, 32'h0, what);
          expect_reg(ERRLOG_COUNT, 32'h0, what);
          expect_drbg_status(12'h000, 4'b0000, {what, ": uninstantiated after"});
        end else begin
          if (!validated_seeded) error({what, ": descriptor validated as uninstantiated"});
          expect_refused(2'd3, sent_count, what);
        end
        close_near_take(wanted < 0);
      end
    end
    drbg_clear_latency = 0;
    drbg_latency       = latency_before;
    report("UNINSTANTIATE around the first beat of a descriptor", e);
  endtask

  task automatic test_drbg_interval();
    int unsigned e = errors;
    clear_events();
    expect_reg(DRBG_INTERVAL, 32'hffff_ffff, "DRBG_INTERVAL after reset");
    if (drbg_interval !== 32'hffff_ffff) error("interval port after reset");
    reg_write(DRBG_INTERVAL, 32'h10);
    expect_reg(DRBG_INTERVAL, 32'h10, "DRBG_INTERVAL written");
    reg_write(DRBG_INTERVAL, 32'h0);
    expect_reg(DRBG_INTERVAL, 32'h10, "DRBG_INTERVAL write of 0");
    if (drbg_interval !== 32'h10) error("interval port after a write of 0");
    reg_write(DRBG_INTERVAL, 32'h1);
    expect_reg(DRBG_INTERVAL, 32'h1, "DRBG_INTERVAL of 1");
    if (drbg_interval !== 32'h1) error("interval port of 1");
    reg_write(DRBG_INTERVAL, 32'hffff_fffe);
    expect_reg(DRBG_INTERVAL, 32'hffff_fffe, "DRBG_INTERVAL of 2^32 - 2");
    reg_write(DRBG_STATUS, 32'hffff_ffff);
    expect_drbg_status(12'h000, 4'b0000, "DRBG_STATUS is read-only");
    expect_reg(STICKY, 32'h0, "interval writes");
    expect_reg(ERRLOG_COUNT, 32'h0, "interval writes");
    report("DRBG interval", e);
  endtask

  task automatic test_drbg_events();
    int unsigned e = errors;
    int unsigned first = sq_tail;
    logic [31:0] entry;
    logic [31:0] rest[$];
    clear_events();

    // each event alone
    drbg_fire(DRBG_EVENT_RESEED_REQUIRED);
    expect_reg(STICKY, 32'h100, "reseed required");
    expect_log(LOG_DRBG_RESEED_REQUIRED[6:0], 24'd0, "reseed required");
    expect_reg(IRQ_STATUS, 32'h2, "reseed required");
    clear_events();
    drbg_fire(DRBG_EVENT_SELFTEST_FAILED);
    expect_reg(STICKY, 32'h200, "self-test failed");
    expect_log(LOG_DRBG_SELFTEST_FAILED[6:0], 24'd0, "self-test failed");
    expect_reg(IRQ_STATUS, 32'h2, "self-test failed");
    clear_events();

    // both against job-table entries and a refusal
    fork
      begin
        for (int unsigned i = 0; i < 12; i++) begin
          @(negedge clk);
          log_valid        = 1'b1;
          log_code         = 8'h30 + 8'(i);
          log_info         = 24'h200 + 24'(i);
          drbg_event_valid = i < 2;
          drbg_event       = (i == 0) ? DRBG_EVENT_RESEED_REQUIRED : DRBG_EVENT_SELFTEST_FAILED;
        end
        @(negedge clk);
        log_valid        = 1'b0;
        drbg_event_valid = 1'b0;
      end
      begin
        cycles(2);
        reg_write(DRBG_CTRL, 32'h1);
      end
    join
    cycles(4);
    expect_reg(ERRLOG_COUNT, 32'd15, "events against job-table entries");
    for (int unsigned i = 0; i < 12; i++) begin
      expect_log(7'h30 + 7'(i), 24'h200 + 24'(i), "job-table entries first");
    end
    for (int unsigned i = 0; i < 3; i++) begin
      reg_read(ERRLOG, entry);
      rest.push_back(entry);
    end
    rest.sort();
    if (rest[0] != {1'b1, LOG_DRBG_REFUSED[6:0], 24'd1} ||
        rest[1] != {1'b1, LOG_DRBG_RESEED_REQUIRED[6:0], 24'd0} ||
        rest[2] != {1'b1, LOG_DRBG_SELFTEST_FAILED[6:0], 24'd0}) begin
      error($sformatf("events behind the job-table entries %p", rest));
    end
    expect_reg(STICKY, 32'h380, "events against job-table entries");
    expect_reg(IRQ_STATUS, 32'h2, "events against job-table entries");
    clear_events();

    // in the cycle of a descriptor fetch error
    fail_beat(sq_beat(sq_tail, 0), AXI_RESP_SLVERR);
    drbg_fetch_hits = 0;
    drbg_on_fetch_error = 1'b1;
    post(1);
    while (drbg_fetch_hits == 0) @(posedge clk);
    @(negedge clk);
    drbg_on_fetch_error = 1'b0;
    drbg_event_valid = 1'b0;
    cycles(4);
    expect_reg(STICKY, 32'h108, "event with a fetch error");
    expect_reg(ERRLOG_COUNT, 32'd2, "event with a fetch error");
    for (int unsigned i = 0; i < 2; i++) begin
      reg_read(ERRLOG, entry);
      rest[i] = entry;
    end
    rest = rest[0:1];
    rest.sort();
    if (rest[0] != {1'b1, LOG_SQ_FETCH_ERROR[6:0], 24'(first)} ||
        rest[1] != {1'b1, LOG_DRBG_RESEED_REQUIRED[6:0], 24'd0})
      error($sformatf("entries %h %h with a fetch error", rest[0], rest[1]));
    u_mem.store.windows.delete();
    reg_write(RESTART, 32'h1);
    run_jobs(1);
    clear_events();

    // with a full log
    for (int unsigned i = 0; i < 16; i++) begin
      @(negedge clk);
      log_valid = 1'b1;
      log_code  = 8'h40 + 8'(i);
      log_info  = 24'h300 + 24'(i);
    end
    @(negedge clk);
    log_valid = 1'b0;
    drbg_fire(DRBG_EVENT_RESEED_REQUIRED);
    drbg_fire(DRBG_EVENT_SELFTEST_FAILED);
    reg_write(DRBG_CTRL, 32'h2);
    expect_reg(ERRLOG_COUNT, 32'd16, "events with a full log");
    expect_reg(STICKY, 32'h3a0, "events with a full log");
    expect_reg(IRQ_STATUS, 32'h2, "events with a full log");
    for (int unsigned i = 0; i < 16; i++) begin
      expect_log(7'h40 + 7'(i), 24'h300 + 24'(i), "full log keeps its entries");
    end
    expect_reg(ERRLOG, 32'h0, "nothing logged with a full log");
    clear_events();
    report("DRBG events in the error log", e);
  endtask

  // The block is reset with state in every DRBG register, and the first accesses are presented
  // while the reset is still asserted.
  task automatic test_drbg_reset();
    int unsigned e = errors;
    logic [31:0] interval_read;
    random_seeds();
    write_seeds(12'h0ff);
    reg_write(DRBG_CTRL, 32'h1);
    reg_write(DRBG_INTERVAL, 32'h1234);
    reg_write(STICKY, 32'h0);
    expect_reg(STICKY, 32'h80, "refusal sent_count reset");
    cycles(2);
    rst_n = 1'b0;
    awaddr  <= DRBG_SEED0 + 12'h14;
    wdata   <= 32'h5a5a_0001;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    araddr  <= DRBG_INTERVAL;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    cycles(3);
    if (awready || wready || arready) error("DRBG register access taken in reset");
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    while (!rvalid) @(posedge clk);
    interval_read = rdata;
    cycles(2);
    rready <= 1'b0;
    bready <= 1'b0;
    if (aw_taken_cycle != reset_cycle + 2 || ar_taken_cycle != reset_cycle + 2) begin
      error($sformatf(
            "first accesses taken %0d and %0d cycles after reset, expected 2",
            aw_taken_cycle - reset_cycle,
            ar_taken_cycle - reset_cycle
            ));
    end
    if (interval_read !== 32'hffff_ffff)
      error($sformatf("DRBG_INTERVAL %h after reset", interval_read));
    if (drbg_interval !== 32'hffff_ffff) error("interval port after reset");
    expect_drbg_status(12'h020, 4'b0000, "first write after reset");
    expect_reg(STICKY, 32'h0, "STICKY after reset");
    for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) begin
      if (i != 5 && seed_peek[i] != '0) error($sformatf("seed word %0d kept by reset", i));
    end
    if (seed_peek[5] != 32'h5a5a_0001) error("seed word written in the first cycle");
    report("DRBG registers after reset and in its first cycle", e);
  endtask

  task automatic test_drbg_absent();
    int unsigned e = errors;
    clear_events();
    drbg_all_ones = 1'b1;
    random_seeds();
    write_seeds('1);
    expect_reg(DRBG_STATUS, 32'h0, "DRBG_STATUS without a DRBG");
    if (drbg_seeded) error("INSTANTIATED given to admission without a DRBG");
    for (int unsigned i = 0; i < DRBG_SEED_WORDS; i++) begin
      expect_reg(DRBG_SEED0 + 12'(4 * i), 32'h0, "seed word without a DRBG");
    end
    expect_reg(DRBG_INTERVAL, 32'h0, "DRBG_INTERVAL without a DRBG");
    reg_write(DRBG_INTERVAL, 32'h5);
    expect_reg(DRBG_INTERVAL, 32'h0, "DRBG_INTERVAL written without a DRBG");
    for (int unsigned command = 0; command < 4; command++) reg_write(DRBG_CTRL, command);
    drbg_fire(DRBG_EVENT_RESEED_REQUIRED);
    drbg_fire(DRBG_EVENT_SELFTEST_FAILED);
    expect_reg(DRBG_CTRL, 32'h0, "DRBG_CTRL without a DRBG");
    expect_reg(DRBG_STATUS, 32'h0, "DRBG_STATUS without a DRBG");
    expect_reg(STICKY, 32'h0, "no DRBG refusal or event");
    expect_reg(ERRLOG_COUNT, 32'h0, "no DRBG refusal or event");
    expect_reg(IRQ_STATUS, 32'h0, "no DRBG refusal or event");
    if (drbg_pulses != 0) error("DRBG command sent without a DRBG");
    drbg_all_ones = 1'b0;
    report("DRBG registers of a build without batch verification", e);
  endtask

  initial begin
    awvalid          = 1'b0;
    wvalid           = 1'b0;
    bready           = 1'b0;
    arvalid          = 1'b0;
    rready           = 1'b0;
    awaddr           = '0;
    araddr           = '0;
    wdata            = '0;
    wstrb            = '0;
    cpl_valid        = 1'b0;
    cpl              = '0;
    desc_ready       = 1'b0;
    jobs_busy        = 1'b0;
    log_valid        = 1'b0;
    log_code         = '0;
    log_info         = '0;
    perf_mul         = 1'b0;
    perf_lin         = 1'b0;
    dst_rd_en        = 1'b0;
    dst_rd_slot      = '0;
    dst_rd_word      = '0;
    drbg_event_valid = 1'b0;
    drbg_event       = DRBG_EVENT_RESEED_REQUIRED;
    for (int unsigned i = 0; i < RING_ENTRIES; i++) cpl_count[i] = 0;
    cycles(3);
    if (awready || wready || arready || irq) error("register port active in reset");
    rst_n = 1'b1;

    arm_watchdog("register access", 1_000);
    test_registers();
    if (HasBatch) begin
      arm_watchdog("constant table lock and refusals", 1_200);
      test_constants();
      arm_watchdog("constant table written bits and part record", 140_000);
      test_const_parts();
      arm_watchdog("DST staging, commit and refusals", 1_000);
      test_dst();
      arm_watchdog("ring fetch and completion", 3_000);
      test_rings();
      arm_watchdog("descriptor fetch error and restart", 2_500);
      test_fetch_error();
      arm_watchdog("rejected head completes while the rest of its entry is held", 5_000);
      test_head_rejected_held();
      arm_watchdog("no fetch while the stage holds a descriptor", 2_000);
      test_fetch_behind_stage();
      arm_watchdog("passed head dropped on a later-beat error, then read again", 3_000);
      test_passed_head_dropped();
      arm_watchdog("later-beat error after a rejected head", 3_000);
      test_rejected_head_error();
      arm_watchdog("RESTART in the cycle of an error response", 4_000);
      test_restart_races();
      arm_watchdog("completion write error and restart", 3_000);
      test_write_error();
      arm_watchdog("full completion ring", 2_000);
      test_full_ring();
      arm_watchdog("completion writes behind a long write", 2_000);
      test_write_contention();
      arm_watchdog("full submission ring and both rings wrapping", 18_000);
      test_ring_wrap();
      arm_watchdog("interrupt coalescing by count and timer", 2_500);
      test_coalescing();
      arm_watchdog("error log", 500);
      test_errlog();
      arm_watchdog("performance counters", 500);
      test_counters();
      arm_watchdog("unlock and commit against admission", 500);
      test_unlock_race();
      arm_watchdog("drain", 1_000);
      test_drain();
      arm_watchdog("DRBG interval", 300);
      test_drbg_interval();
      arm_watchdog("DRBG seed words and commands", 6_500);
      test_drbg_commands();
      arm_watchdog("DRBG command right behind the previous one", 300);
      test_drbg_back_to_back();
      arm_watchdog("UNINSTANTIATE against jobs and admission", 2_500);
      test_drbg_uninstantiate();
      arm_watchdog("UNINSTANTIATE around the first beat of a descriptor", 8_000);
      test_drbg_uninstantiate_race();
      arm_watchdog("DRBG events in the error log", 1_200);
      test_drbg_events();
      arm_watchdog("reset clears the written bits", 20_000);
      test_reset_clears();
      arm_watchdog("DRBG registers after reset and in its first cycle", 300);
      test_drbg_reset();
    end else begin
      arm_watchdog("error log", 500);
      test_errlog();
      arm_watchdog("DRBG registers of a build without batch verification", 600);
      test_drbg_absent();
    end

    if (u_mem.errors != 0) begin
      $display("memory model reported %0d errors", u_mem.errors);
      if (failed == 0) failed = 1;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr unit tests failed");
    $finish;
  end

  // The whole run ends at about 134,000 time units, so a hang stops at ten times that.
  initial begin
    #1_400_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
