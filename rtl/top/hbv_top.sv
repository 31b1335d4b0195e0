// Hodder-BLS top level: the units connected behind the AXI ports.
`ifndef HBV_TOP_CFG
`define HBV_TOP_CFG hbv_pkg::HBV_CFG_DEFAULT
`endif

module hbv_top
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg = `HBV_TOP_CFG
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // register port
    input  logic [ AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [ AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [             3:0] s_axil_wstrb,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    output logic [             1:0] s_axil_bresp,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    input  logic [ AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    output logic [ AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    // memory port
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    output logic                    irq_o
);

  localparam int unsigned ClientRing = 0;
  localparam int unsigned ClientParse = 1;
  localparam int unsigned ClientXmd = 2;

  // RESET
  logic rst_n;

  hbv_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // HOST MEMORY CLIENTS
  logic        [NUM_CLIENTS-1:0] rd_req_valid;
  logic        [NUM_CLIENTS-1:0] rd_req_ready;
  hbv_rd_req_t                   rd_req       [NUM_CLIENTS];
  logic        [NUM_CLIENTS-1:0] rd_beat_valid;
  hbv_rd_beat_t                  rd_beat      [NUM_CLIENTS];
  logic        [NUM_CLIENTS-1:0] rd_credit;
  logic        [NUM_CLIENTS-1:0] wr_req_valid;
  logic        [NUM_CLIENTS-1:0] wr_req_ready;
  hbv_wr_req_t                   wr_req       [NUM_CLIENTS];
  logic        [NUM_CLIENTS-1:0] wr_beat_valid;
  logic        [NUM_CLIENTS-1:0] wr_beat_ready;
  hbv_wr_beat_t                  wr_beat      [NUM_CLIENTS];
  logic        [NUM_CLIENTS-1:0] wr_rsp_valid;
  hbv_wr_rsp_t                   wr_rsp;
  logic                          dma_fail_valid;
  hbv_fail_t                     dma_fail;
  logic                          drain;
  logic                          bus_idle;

  // JOB TABLE SIGNALS
  logic                             head_valid;
  logic                             desc_valid;
  logic                             desc_ready;
  logic                             desc_drop;
  logic                             stage_busy;
  logic                             head_rejected;
  hbv_desc_t                        desc;
  logic        [    RING_IDX_W-1:0] desc_index;
  logic                             cpl_valid;
  logic                             cpl_ready;
  hbv_cpl_t                         cpl;
  logic                             abort_valid;
  logic        [         TAG_W-1:0] abort_tag;
  logic                             jobs_busy;
  logic                             const_locked;
  logic        [   CONST_PARTS-1:0] const_complete;
  logic        [     DST_SLOTS-1:0] dst_valid;
  logic                             log_valid;
  logic        [               7:0] log_code;
  logic        [              23:0] log_info;
  logic                             const_wr_valid;
  hbv_const_wr_t                    const_wr;
  logic        [   DST_SLOTS*8-1:0] dst_len;
  logic                             dst_rd_en;
  logic        [    DST_SLOT_W-1:0] dst_rd_slot;
  logic        [               5:0] dst_rd_word;
  logic        [              31:0] dst_rd_data;
  logic                             budget_valid;
  logic        [         CTX_W-1:0] budget_ctx;
  logic        [              31:0] budget_bytes;
  logic                             flush_valid;
  logic        [         CTX_W-1:0] flush_ctx;
  logic        [MAX_CONTEXTS*GEN_W-1:0] ctx_gen;

  logic                             map_start_valid;
  logic                             map_start_ready;
  hbv_start_t                       map_start;
  logic                             g2_start_valid;
  logic                             g2_start_ready;
  hbv_start_t                       g2_start;
  logic                             g1_start_valid;
  logic                             g1_start_ready;
  hbv_start_t                       g1_start;
  logic                             pair_start_valid;
  logic                             pair_start_ready;
  hbv_start_t                       pair_start;
  logic                             barrier_valid;
  logic                             barrier_ready;
  hbv_barrier_t                     barrier;
  logic                             parse_fail_valid;
  hbv_fail_t                        parse_fail;
  logic                             leg_fail_valid;
  hbv_fail_t                        leg_fail;
  logic                             xmd_start_valid;
  logic                             xmd_start_ready;
  hbv_xmd_start_t                   xmd_start;
  logic                             xmd_done_valid;
  hbv_done_t                        xmd_done;
  logic                             parse_cmd_valid;
  logic                             parse_cmd_ready;
  hbv_parse_cmd_t                   parse_cmd;
  logic                             parse_done_valid;
  logic                             rec_valid;
  hbv_record_t                      rec;
  hbv_done_t                        parse_done;
  logic                             out_valid;
  logic                             out_ready;
  hbv_out_req_t                     out_req;
  logic                             out_done_valid;
  hbv_out_done_t                    out_done;
  logic                             page_req_valid;
  logic                             page_req_ready;
  hbv_page_req_t                    page_req;
  logic                             page_grant_valid;
  hbv_done_t                        page_grant;

  logic [MAX_CONTEXTS-1:0] sched_idle;
  logic [MAX_CONTEXTS-1:0] orf_idle;
  logic [MAX_CONTEXTS-1:0] fmul_idle;
  logic [MAX_CONTEXTS-1:0] dma_idle;
  logic [MAX_CONTEXTS-1:0] parse_idle;
  logic [MAX_CONTEXTS-1:0] xmd_idle;
  logic [MAX_CONTEXTS-1:0] map_idle;
  logic [MAX_CONTEXTS-1:0] g2_idle;
  logic [MAX_CONTEXTS-1:0] g1_idle;
  logic [MAX_CONTEXTS-1:0] pair_idle;

  // FIELD ENGINE SIGNALS
  logic                                map_mop_valid;
  hbv_mop_push_t                       map_mop;
  logic                                g2_mop_valid;
  hbv_mop_push_t                       g2_mop;
  logic                                g1_mop_valid;
  hbv_mop_push_t                       g1_mop;
  logic                                pair_mop_valid;
  hbv_mop_push_t                       pair_mop;
  hbv_page_map_t                       page_map;
  hbv_page_owner_t [   POOL_PAGES-1:0] page_owner;
  logic          [    MAX_CONTEXTS-1:0] mop_space;
  logic          [MAX_CONTEXTS*NUM_FLAGS-1:0] flags;
  logic          [    MAX_CONTEXTS-1:0] flag_busy;
  logic          [MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;
  logic                                mul_issue_valid;
  hbv_mul_issue_t                      mul_issue;
  logic                                lin_issue_valid;
  hbv_lin_issue_t                      lin_issue;
  logic                                leg_issue_valid;
  hbv_leg_issue_t                      leg_issue;
  logic                                leg_issue_ready;
  logic                                mul_valid;
  hbv_mul_req_t                        mul_req;
  logic                                lin_valid;
  hbv_lin_req_t                        lin_req;
  logic                                leg_valid;
  logic                                leg_ready;
  hbv_leg_req_t                        leg_req;
  logic                                mul_wb_valid;
  hbv_wb_t                             mul_wb;
  logic                                lin_wb_valid;
  hbv_wb_t                             lin_wb;
  logic                                store_valid;
  hbv_store_t                          store;
  logic                                sched_mul_wb_valid_q;
  hbv_wb_t                             sched_mul_wb_q;
  logic                                sched_lin_wb_valid_q;
  hbv_wb_t                             sched_lin_wb_q;
  logic                                leg_rsp_valid;
  hbv_leg_rsp_t                        leg_rsp;
  logic          [    LB_PRODUCERS-1:0] lb_wr_valid;
  logic          [    LB_PRODUCERS-1:0] lb_wr_ready;
  hbv_lb_wr_t    [    LB_PRODUCERS-1:0] lb_wr;
  logic                                perf_mul_issue;
  logic                                perf_lin_issue;

  // SCALARS OF BATCH VERIFICATION
  logic             drbg_cmd_valid;
  hbv_drbg_cmd_t    drbg_cmd;
  logic      [31:0] drbg_interval;
  hbv_drbg_status_t drbg_status;
  logic             drbg_event_valid;
  hbv_drbg_event_e  drbg_event;
  logic             drbg_seeded;
  logic             scalar_req_valid;
  logic             scalar_req_ready;
  hbv_scalar_req_t  scalar_req;
  logic             scalar_rsp_valid;
  hbv_scalar_rsp_t  scalar_rsp;

  // REGISTERS AND RINGS
  hbv_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .rd_req_valid_o    (rd_req_valid[ClientRing]),
      .rd_req_ready_i    (rd_req_ready[ClientRing]),
      .rd_req_o          (rd_req[ClientRing]),
      .rd_beat_valid_i   (rd_beat_valid[ClientRing]),
      .rd_beat_i         (rd_beat[ClientRing]),
      .rd_credit_o       (rd_credit[ClientRing]),
      .wr_req_valid_o    (wr_req_valid[ClientRing]),
      .wr_req_ready_i    (wr_req_ready[ClientRing]),
      .wr_req_o          (wr_req[ClientRing]),
      .wr_beat_valid_o   (wr_beat_valid[ClientRing]),
      .wr_beat_ready_i   (wr_beat_ready[ClientRing]),
      .wr_beat_o         (wr_beat[ClientRing]),
      .wr_rsp_valid_i    (wr_rsp_valid[ClientRing]),
      .wr_rsp_i          (wr_rsp),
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
      .jobs_busy_i       (jobs_busy),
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
      .perf_mul_issue_i  (perf_mul_issue),
      .perf_lin_issue_i  (perf_lin_issue),
      .drbg_cmd_valid_o  (drbg_cmd_valid),
      .drbg_cmd_o        (drbg_cmd),
      .drbg_interval_o   (drbg_interval),
      .drbg_status_i     (drbg_status),
      .drbg_event_valid_i(drbg_event_valid),
      .drbg_event_i      (drbg_event),
      .drbg_seeded_o     (drbg_seeded),
      .irq_o             (irq_o)
  );

  // The DRBG takes the job table's context flush, which withdraws a waiting request and drops
  // the result of one being generated.
  if (hbv_has_batch(Cfg)) begin : g_drbg
    hbv_drbg #(
        .Cfg(Cfg)
    ) u_drbg (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .cmd_valid_i  (drbg_cmd_valid),
        .cmd_i        (drbg_cmd),
        .interval_i   (drbg_interval),
        .status_o     (drbg_status),
        .event_valid_o(drbg_event_valid),
        .event_o      (drbg_event),
        .req_valid_i  (scalar_req_valid),
        .req_ready_o  (scalar_req_ready),
        .req_i        (scalar_req),
        .flush_valid_i(flush_valid),
        .flush_ctx_i  (flush_ctx),
        .rsp_valid_o  (scalar_rsp_valid),
        .rsp_o        (scalar_rsp)
    );
  end else begin : g_no_drbg
    // No job of this build asks for a scalar, and the DRBG registers read 0.
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_drbg;
`pragma diagnostic pop
    assign unused_drbg = ^{drbg_cmd_valid, drbg_cmd, drbg_interval, scalar_req_valid, scalar_req};
    /* verilator lint_on UNUSEDSIGNAL */
    assign drbg_status      = '0;
    assign drbg_event_valid = 1'b0;
    assign drbg_event       = DRBG_EVENT_RESEED_REQUIRED;
    assign scalar_req_ready = 1'b0;
    assign scalar_rsp_valid = 1'b0;
    assign scalar_rsp       = '0;
  end

  // MEMORY MASTER
  // The ring client never writes results and xmd never writes, so their unused
  // write ports are tied off.
  assign wr_req_valid[ClientXmd]  = 1'b0;
  assign wr_req[ClientXmd]        = '0;
  assign wr_beat_valid[ClientXmd] = 1'b0;
  assign wr_beat[ClientXmd]       = '0;

  hbv_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .drain_i        (drain),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .rd_credit_i    (rd_credit),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .fail_valid_o   (dma_fail_valid),
      .fail_o         (dma_fail),
      .budget_valid_i (budget_valid),
      .budget_ctx_i   (budget_ctx),
      .budget_bytes_i (budget_bytes),
      .flush_valid_i  (flush_valid),
      .flush_ctx_i    (flush_ctx),
      .idle_o         (dma_idle),
      .bus_idle_o     (bus_idle),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // JOB TABLE

  hbv_jobs #(
      .Cfg(Cfg)
  ) u_jobs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .head_valid_i       (head_valid),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_drop_i        (desc_drop),
      .desc_i             (desc),
      .desc_index_i       (desc_index),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready),
      .cpl_o              (cpl),
      .abort_valid_i      (abort_valid),
      .abort_tag_i        (abort_tag),
      .jobs_busy_o        (jobs_busy),
      .stage_busy_o       (stage_busy),
      .head_rejected_o    (head_rejected),
      .const_locked_i     (const_locked),
      .const_complete_i   (const_complete),
      .dst_valid_i        (dst_valid),
      .log_valid_o        (log_valid),
      .log_code_o         (log_code),
      .log_info_o         (log_info),
      .map_start_valid_o  (map_start_valid),
      .map_start_ready_i  (map_start_ready),
      .map_start_o        (map_start),
      .g2_start_valid_o   (g2_start_valid),
      .g2_start_ready_i   (g2_start_ready),
      .g2_start_o         (g2_start),
      .g1_start_valid_o   (g1_start_valid),
      .g1_start_ready_i   (g1_start_ready),
      .g1_start_o         (g1_start),
      .pair_start_valid_o (pair_start_valid),
      .pair_start_ready_i (pair_start_ready),
      .pair_start_o       (pair_start),
      .barrier_valid_i    (barrier_valid),
      .barrier_ready_o    (barrier_ready),
      .barrier_i          (barrier),
      .dma_fail_valid_i   (dma_fail_valid),
      .dma_fail_i         (dma_fail),
      .parse_fail_valid_i (parse_fail_valid),
      .parse_fail_i       (parse_fail),
      .leg_fail_valid_i   (leg_fail_valid),
      .leg_fail_i         (leg_fail),
      .xmd_start_valid_o  (xmd_start_valid),
      .xmd_start_ready_i  (xmd_start_ready),
      .xmd_start_o        (xmd_start),
      .xmd_done_valid_i   (xmd_done_valid),
      .xmd_done_i         (xmd_done),
      .parse_cmd_valid_o  (parse_cmd_valid),
      .parse_cmd_ready_i  (parse_cmd_ready),
      .parse_cmd_o        (parse_cmd),
      .parse_done_valid_i (parse_done_valid),
      .parse_done_i       (parse_done),
      .record_msg_valid_i (rec_valid),
      .record_msg_i       (rec),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready),
      .out_o              (out_req),
      .out_done_valid_i   (out_done_valid),
      .out_done_i         (out_done),
      .page_req_valid_o   (page_req_valid),
      .page_req_ready_i   (page_req_ready),
      .page_req_o         (page_req),
      .page_grant_valid_i (page_grant_valid),
      .page_grant_i       (page_grant),
      .scalar_req_valid_o (scalar_req_valid),
      .scalar_req_ready_i (scalar_req_ready),
      .scalar_req_o       (scalar_req),
      .scalar_rsp_valid_i (scalar_rsp_valid),
      .scalar_rsp_i       (scalar_rsp),
      .drbg_instantiated_i(drbg_seeded),
      .budget_valid_o     (budget_valid),
      .budget_ctx_o       (budget_ctx),
      .budget_bytes_o     (budget_bytes),
      .flush_valid_o      (flush_valid),
      .flush_ctx_o        (flush_ctx),
      .sched_idle_i       (sched_idle),
      .orf_idle_i         (orf_idle),
      .fmul_idle_i        (fmul_idle),
      .dma_idle_i         (dma_idle),
      .parse_idle_i       (parse_idle),
      .xmd_idle_i         (xmd_idle),
      .map_idle_i         (map_idle),
      .g2_idle_i          (g2_idle),
      .g1_idle_i          (g1_idle),
      .pair_idle_i        (pair_idle),
      .ctx_gen_o          (ctx_gen)
  );

  // ENCODINGS AND RESULT WRITE
  hbv_parse #(
      .Cfg(Cfg)
  ) u_parse (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .parse_cmd_valid_i (parse_cmd_valid),
      .parse_cmd_ready_o (parse_cmd_ready),
      .parse_cmd_i       (parse_cmd),
      .parse_done_valid_o(parse_done_valid),
      .parse_done_o      (parse_done),
      .parse_fail_valid_o(parse_fail_valid),
      .parse_fail_o      (parse_fail),
      .rec_valid_o       (rec_valid),
      .rec_o             (rec),
      .out_valid_i       (out_valid),
      .out_ready_o       (out_ready),
      .out_i             (out_req),
      .out_done_valid_o  (out_done_valid),
      .out_done_o        (out_done),
      .flush_valid_i     (flush_valid),
      .flush_ctx_i       (flush_ctx),
      .idle_o            (parse_idle),
      .rd_req_valid_o    (rd_req_valid[ClientParse]),
      .rd_req_ready_i    (rd_req_ready[ClientParse]),
      .rd_req_o          (rd_req[ClientParse]),
      .rd_beat_valid_i   (rd_beat_valid[ClientParse]),
      .rd_beat_i         (rd_beat[ClientParse]),
      .rd_credit_o       (rd_credit[ClientParse]),
      .wr_req_valid_o    (wr_req_valid[ClientParse]),
      .wr_req_ready_i    (wr_req_ready[ClientParse]),
      .wr_req_o          (wr_req[ClientParse]),
      .wr_beat_valid_o   (wr_beat_valid[ClientParse]),
      .wr_beat_ready_i   (wr_beat_ready[ClientParse]),
      .wr_beat_o         (wr_beat[ClientParse]),
      .wr_rsp_valid_i    (wr_rsp_valid[ClientParse]),
      .wr_rsp_i          (wr_rsp),
      .lb_valid_i        (lb_valid),
      .lb_wr_valid_o     (lb_wr_valid[LB_PRODUCER_PARSE]),
      .lb_wr_ready_i     (lb_wr_ready[LB_PRODUCER_PARSE]),
      .lb_wr_o           (lb_wr[LB_PRODUCER_PARSE]),
      .store_valid_i     (store_valid),
      .store_i           (store)
  );

  // MESSAGE EXPANSION
  hbv_xmd #(
      .Cfg(Cfg)
  ) u_xmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .xmd_start_valid_i(xmd_start_valid),
      .xmd_start_ready_o(xmd_start_ready),
      .xmd_start_i      (xmd_start),
      .xmd_done_valid_o (xmd_done_valid),
      .xmd_done_o       (xmd_done),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (xmd_idle),
      .rd_req_valid_o   (rd_req_valid[ClientXmd]),
      .rd_req_ready_i   (rd_req_ready[ClientXmd]),
      .rd_req_o         (rd_req[ClientXmd]),
      .rd_beat_valid_i  (rd_beat_valid[ClientXmd]),
      .rd_beat_i        (rd_beat[ClientXmd]),
      .rd_credit_o      (rd_credit[ClientXmd]),
      .dst_len_i        (dst_len),
      .dst_rd_en_o      (dst_rd_en),
      .dst_rd_slot_o    (dst_rd_slot),
      .dst_rd_word_o    (dst_rd_word),
      .dst_rd_data_i    (dst_rd_data),
      .lb_valid_i       (lb_valid),
      .lb_wr_valid_o    (lb_wr_valid[LB_PRODUCER_XMD]),
      .lb_wr_ready_i    (lb_wr_ready[LB_PRODUCER_XMD]),
      .lb_wr_o          (lb_wr[LB_PRODUCER_XMD])
  );

  // MICROCODE UNITS
  hbv_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_valid_i(map_start_valid),
      .start_ready_o(map_start_ready),
      .start_i      (map_start),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .idle_o       (map_idle),
      .mop_valid_o  (map_mop_valid),
      .mop_o        (map_mop),
      .mop_space_i  (mop_space),
      .flags_i      (flags),
      .flag_busy_i  (flag_busy),
      .lb_valid_i   (lb_valid),
      .page_map_i   ('0)
  );

  hbv_g2 #(
      .Cfg(Cfg)
  ) u_g2 (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_valid_i (g2_start_valid),
      .start_ready_o (g2_start_ready),
      .start_i       (g2_start),
      .flush_valid_i (flush_valid),
      .flush_ctx_i   (flush_ctx),
      .idle_o        (g2_idle),
      .mop_valid_o   (g2_mop_valid),
      .mop_o         (g2_mop),
      .mop_space_i   (mop_space),
      .flags_i       (flags),
      .flag_busy_i   (flag_busy),
      .lb_valid_i    (lb_valid),
      .page_map_i    (page_map),
      .scalar_valid_i(scalar_rsp_valid),
      .scalar_i      (scalar_rsp)
  );

  if (Cfg.has_g1) begin : g_g1
    hbv_g1 #(
        .Cfg(Cfg)
    ) u_g1 (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .start_valid_i (g1_start_valid),
        .start_ready_o (g1_start_ready),
        .start_i       (g1_start),
        .flush_valid_i (flush_valid),
        .flush_ctx_i   (flush_ctx),
        .idle_o        (g1_idle),
        .mop_valid_o   (g1_mop_valid),
        .mop_o         (g1_mop),
        .mop_space_i   (mop_space),
        .flags_i       (flags),
        .flag_busy_i   (flag_busy),
        .lb_valid_i    (lb_valid),
        .page_map_i    (page_map),
        .scalar_valid_i(scalar_rsp_valid),
        .scalar_i      (scalar_rsp)
    );
  end else begin : g_no_g1
    // The job table never starts a unit the build lacks.
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_start;
`pragma diagnostic pop
    assign unused_start = ^{g1_start_valid, g1_start};
    /* verilator lint_on UNUSEDSIGNAL */
    assign g1_start_ready = 1'b0;
    assign g1_idle        = '1;
    assign g1_mop_valid   = 1'b0;
    assign g1_mop         = '0;
  end

  if (Cfg.has_pairing) begin : g_pair
    hbv_pair #(
        .Cfg(Cfg)
    ) u_pair (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .start_valid_i     (pair_start_valid),
        .start_ready_o     (pair_start_ready),
        .start_i           (pair_start),
        .flush_valid_i     (flush_valid),
        .flush_ctx_i       (flush_ctx),
        .idle_o            (pair_idle),
        .mop_valid_o       (pair_mop_valid),
        .mop_o             (pair_mop),
        .mop_space_i       (mop_space),
        .flags_i           (flags),
        .flag_busy_i       (flag_busy),
        .lb_valid_i        (lb_valid),
        .page_req_valid_i  (page_req_valid),
        .page_req_ready_o  (page_req_ready),
        .page_req_i        (page_req),
        .page_grant_valid_o(page_grant_valid),
        .page_grant_o      (page_grant),
        .page_map_o        (page_map),
        .page_owner_o      (page_owner)
    );
  end else begin : g_no_pair
    // The job table never starts a pairing or asks for pages in this build.
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_start;
`pragma diagnostic pop
    assign unused_start = ^{pair_start_valid, pair_start, page_req_valid, page_req};
    /* verilator lint_on UNUSEDSIGNAL */
    assign pair_start_ready = 1'b0;
    assign pair_idle        = '1;
    assign pair_mop_valid   = 1'b0;
    assign pair_mop         = '0;
    assign page_req_ready   = 1'b0;
    assign page_grant_valid = 1'b0;
    assign page_grant       = '0;
    assign page_map         = '0;
    assign page_owner       = '0;
  end

  // WRITE-BACK TRANSPORT TO THE SCHEDULER
  // The scheduler sees a write-back in the cycle it reaches the banks, through the same number
  // of registers as the banks' write copies in the operand store.
  if (XPORT_WR != 1) begin : g_xport_wr_check
    $error("the write-back transport to the scheduler is one register");
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sched_mul_wb_valid_q <= 1'b0;
      sched_lin_wb_valid_q <= 1'b0;
    end else begin
      sched_mul_wb_valid_q <= mul_wb_valid;
      sched_lin_wb_valid_q <= lin_wb_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    sched_mul_wb_q      <= mul_wb;
    sched_mul_wb_q.data <= '0;
    sched_lin_wb_q      <= lin_wb;
    sched_lin_wb_q.data <= '0;
  end

  // SCHEDULER
  hbv_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .map_mop_valid_i  (map_mop_valid),
      .map_mop_i        (map_mop),
      .g2_mop_valid_i   (g2_mop_valid),
      .g2_mop_i         (g2_mop),
      .g1_mop_valid_i   (g1_mop_valid),
      .g1_mop_i         (g1_mop),
      .pair_mop_valid_i (pair_mop_valid),
      .pair_mop_i       (pair_mop),
      .mop_space_o      (mop_space),
      .mul_issue_valid_o(mul_issue_valid),
      .mul_issue_o      (mul_issue),
      .lin_issue_valid_o(lin_issue_valid),
      .lin_issue_o      (lin_issue),
      .leg_issue_valid_o(leg_issue_valid),
      .leg_ready_i      (leg_issue_ready),
      .leg_issue_o      (leg_issue),
      .mul_wb_valid_i   (sched_mul_wb_valid_q),
      .mul_wb_i         (sched_mul_wb_q),
      .lin_wb_valid_i   (sched_lin_wb_valid_q),
      .lin_wb_i         (sched_lin_wb_q),
      .leg_rsp_valid_i  (leg_rsp_valid),
      .leg_rsp_i        (leg_rsp),
      .lb_valid_i       (lb_valid),
      .ctx_gen_i        (ctx_gen),
      .flags_o          (flags),
      .flag_busy_o      (flag_busy),
      .barrier_valid_o  (barrier_valid),
      .barrier_ready_i  (barrier_ready),
      .barrier_o        (barrier),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (sched_idle),
      .perf_mul_issue_o (perf_mul_issue),
      .perf_lin_issue_o (perf_lin_issue)
  );

  // OPERAND STORE
  hbv_orf #(
      .Cfg(Cfg)
  ) u_orf (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .mul_issue_valid_i(mul_issue_valid),
      .mul_issue_i      (mul_issue),
      .lin_issue_valid_i(lin_issue_valid),
      .lin_issue_i      (lin_issue),
      .leg_issue_valid_i(leg_issue_valid),
      .leg_issue_i      (leg_issue),
      .leg_ready_o      (leg_issue_ready),
      .mul_valid_o      (mul_valid),
      .mul_req_o        (mul_req),
      .lin_valid_o      (lin_valid),
      .lin_req_o        (lin_req),
      .leg_valid_o      (leg_valid),
      .leg_ready_i      (leg_ready),
      .leg_req_o        (leg_req),
      .mul_wb_valid_i   (mul_wb_valid),
      .mul_wb_i         (mul_wb),
      .lin_wb_valid_i   (lin_wb_valid),
      .lin_wb_i         (lin_wb),
      .store_valid_i    (store_valid),
      .store_i          (store),
      .lb_wr_valid_i    (lb_wr_valid),
      .lb_wr_ready_o    (lb_wr_ready),
      .lb_wr_i          (lb_wr),
      .lb_valid_o       (lb_valid),
      .const_wr_valid_i (const_wr_valid),
      .const_wr_i       (const_wr),
      .ctx_gen_i        (ctx_gen),
      .page_owner_i     (page_owner),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (orf_idle)
  );

  // FIELD UNIT
  hbv_fmul #(
      .Cfg(Cfg)
  ) u_fmul (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .mul_valid_i     (mul_valid),
      .mul_req_i       (mul_req),
      .lin_valid_i     (lin_valid),
      .lin_req_i       (lin_req),
      .leg_valid_i     (leg_valid),
      .leg_req_i       (leg_req),
      .leg_ready_o     (leg_ready),
      .flush_valid_i   (flush_valid),
      .flush_ctx_i     (flush_ctx),
      .mul_wb_valid_o  (mul_wb_valid),
      .mul_wb_o        (mul_wb),
      .lin_wb_valid_o  (lin_wb_valid),
      .lin_wb_o        (lin_wb),
      .store_valid_o   (store_valid),
      .store_o         (store),
      .leg_rsp_valid_o (leg_rsp_valid),
      .leg_rsp_o       (leg_rsp),
      .leg_fail_valid_o(leg_fail_valid),
      .leg_fail_o      (leg_fail),
      .idle_o          (fmul_idle)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The ports stay closed while the synchronized reset holds the logic, which covers rst_ni
  // low and the two edges of the synchronizer after it rises, so these use rst_n undisabled.
  // The first edge of a run is not checked, because flops keep their power-up state until then
  // when the synchronizer already powered up low and rst_n had no falling edge.
  a_reset_register_port :
  assert property (@(posedge clk_i)
      1'b1 ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
          !s_axil_bvalid && !s_axil_rvalid);
  a_reset_memory_port :
  assert property (@(posedge clk_i)
      1'b1 ##1 !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready &&
          !m_axi_rready);

  // outputs hold until taken
  property p_hold(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(
      m_axi_awvalid,
      m_axi_awready,
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (p_hold(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_ar_hold :
  assert property (p_hold(
      m_axi_arvalid,
      m_axi_arready,
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_b_hold :
  assert property (p_hold(s_axil_bvalid, s_axil_bready, s_axil_bresp));
  a_r_hold :
  assert property (p_hold(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}));

  // The interrupt output is registered, so it follows IRQ_STATUS & IRQ_ENABLE one cycle late.
  logic irq_cause;

  assign irq_cause = |(u_csr.irq_status_q & u_csr.irq_enable_q);

  a_irq_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_n) irq_o |-> $past(irq_cause));
  a_irq_raised :
  assert property (@(posedge clk_i) disable iff (!rst_n) irq_cause |=> irq_o);
`endif

endmodule
