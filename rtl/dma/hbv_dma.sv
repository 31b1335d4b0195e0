// AXI4 master that serves the host memory reads and writes of the ring, parse and xmd clients.
module hbv_dma #(
    parameter hbv_pkg::hbv_cfg_t Cfg       = hbv_pkg::HBV_CFG_DEFAULT,
    parameter int unsigned       MaxReads  = hbv_pkg::AXI_MAX_READS,   // a power of two
    parameter int unsigned       MaxWrites = hbv_pkg::AXI_MAX_WRITES,  // a power of two
    parameter type               rd_req_t  = hbv_pkg::hbv_rd_req_t,
    parameter type               rd_beat_t = hbv_pkg::hbv_rd_beat_t,
    parameter type               wr_req_t  = hbv_pkg::hbv_wr_req_t,
    parameter type               wr_beat_t = hbv_pkg::hbv_wr_beat_t,
    parameter type               wr_rsp_t  = hbv_pkg::hbv_wr_rsp_t,
    parameter type               fail_t    = hbv_pkg::hbv_fail_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i, // issue no new burst

    input  logic    [hbv_pkg::NUM_CLIENTS-1:0] rd_req_valid_i,
    output logic    [hbv_pkg::NUM_CLIENTS-1:0] rd_req_ready_o,
    input  rd_req_t                            rd_req_i      [hbv_pkg::NUM_CLIENTS],

    output logic     [hbv_pkg::NUM_CLIENTS-1:0] rd_beat_valid_o,
    output rd_beat_t                            rd_beat_o      [hbv_pkg::NUM_CLIENTS],
    input  logic     [hbv_pkg::NUM_CLIENTS-1:0] rd_credit_i,

    input  logic    [hbv_pkg::NUM_CLIENTS-1:0] wr_req_valid_i,
    output logic    [hbv_pkg::NUM_CLIENTS-1:0] wr_req_ready_o,
    input  wr_req_t                            wr_req_i      [hbv_pkg::NUM_CLIENTS],

    input  logic     [hbv_pkg::NUM_CLIENTS-1:0] wr_beat_valid_i,
    output logic     [hbv_pkg::NUM_CLIENTS-1:0] wr_beat_ready_o,
    input  wr_beat_t                            wr_beat_i      [hbv_pkg::NUM_CLIENTS],

    output logic    [hbv_pkg::NUM_CLIENTS-1:0] wr_rsp_valid_o,
    output wr_rsp_t                            wr_rsp_o,

    output logic  fail_valid_o,
    output fail_t fail_o,

    input logic                      budget_valid_i,
    input logic [hbv_pkg::CTX_W-1:0] budget_ctx_i,
    input logic [              31:0] budget_bytes_i,

    input  logic                             flush_valid_i,
    input  logic [       hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic [hbv_pkg::MAX_CONTEXTS-1:0] idle_o,
    output logic                             bus_idle_o,

    output logic [  hbv_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ hbv_pkg::AXI_LEN_W-1:0] m_axi_awlen,
    output logic [                    2:0] m_axi_awsize,
    output logic [                    1:0] m_axi_awburst,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,

    output logic [hbv_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [hbv_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,

    input  logic [hbv_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                  1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,

    output logic [  hbv_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ hbv_pkg::AXI_LEN_W-1:0] m_axi_arlen,
    output logic [                    2:0] m_axi_arsize,
    output logic [                    1:0] m_axi_arburst,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,

    input  logic [  hbv_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic [hbv_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                    1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready
);

  import hbv_pkg::*;

  localparam int unsigned NumClients = NUM_CLIENTS;
  localparam int unsigned ClientW = 2;
  localparam int unsigned OutW = $clog2(MaxReads + 1);
  localparam logic [2:0] SizeBeat = 3'd4;  // 16 bytes
  localparam logic [1:0] BurstIncr = 2'b01;

  // The outstanding-request queues wrap their pointers
  if ((MaxReads & (MaxReads - 1)) != 0 || (MaxWrites & (MaxWrites - 1)) != 0 || MaxReads == 0
      || MaxWrites == 0) begin : g_limit_check
    $error("the outstanding read and write limits must be powers of two");
  end

  // Ready stays low until the first clock edge after reset.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign m_axi_rready = running_q;
  assign m_axi_bready = running_q;

  // BYTE BUDGETS
  logic [          31:0] budget_q       [MAX_CONTEXTS];
  logic                  prefer_xmd_q;
  logic                  want_parse;
  logic                  want_xmd;
  logic                  grant_xmd;
  logic                  grant_parse;
  logic                  budget_check;
  logic [     CTX_W-1:0] budget_ctx;
  logic [     GEN_W-1:0] budget_gen;
  logic [ MSG_LEN_W-1:0] budget_len;
  logic                  budget_ok;
  logic                  budget_flushed;
  logic                  budget_fail;

  logic [NumClients-1:0] split_valid;
  logic [NumClients-1:0] split_ready;

  assign want_parse     = rd_req_valid_i[CLIENT_PARSE] && split_ready[CLIENT_PARSE];
  assign want_xmd       = rd_req_valid_i[CLIENT_XMD] && split_ready[CLIENT_XMD];
  assign grant_xmd      = want_xmd && (!want_parse || prefer_xmd_q);
  assign grant_parse    = want_parse && !grant_xmd;
  assign budget_check   = grant_parse || grant_xmd;
  assign budget_ctx     = grant_xmd ? rd_req_i[CLIENT_XMD].ctx : rd_req_i[CLIENT_PARSE].ctx;
  assign budget_gen     = grant_xmd ? rd_req_i[CLIENT_XMD].gen : rd_req_i[CLIENT_PARSE].gen;
  assign budget_len     = grant_xmd ? rd_req_i[CLIENT_XMD].len : rd_req_i[CLIENT_PARSE].len;
  assign budget_ok      = budget_q[budget_ctx] >= 32'(budget_len);
  assign budget_flushed = flush_valid_i && (budget_ctx == flush_ctx_i);
  assign budget_fail    = budget_check && !budget_ok && !budget_flushed;

  always_comb begin
    rd_req_ready_o               = '0;
    rd_req_ready_o[CLIENT_RING]  = split_ready[CLIENT_RING];
    rd_req_ready_o[CLIENT_PARSE] = grant_parse;
    rd_req_ready_o[CLIENT_XMD]   = grant_xmd;
    split_valid                  = '0;
    split_valid[CLIENT_RING]     = rd_req_valid_i[CLIENT_RING];
    split_valid[CLIENT_PARSE]    = grant_parse && budget_ok && !budget_flushed;
    split_valid[CLIENT_XMD]      = grant_xmd && budget_ok && !budget_flushed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_xmd_q <= 1'b0;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) budget_q[c] <= '0;
    end else begin
      if (budget_check) prefer_xmd_q <= grant_parse;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (budget_valid_i && (budget_ctx_i == CTX_W'(c))) begin
          budget_q[c] <= budget_bytes_i;
        end else if (budget_check && budget_ok && !budget_flushed &&
                     (budget_ctx == CTX_W'(c))) begin
          budget_q[c] <= budget_q[c] - 32'(budget_len);
        end
      end
    end
  end

  // READ CLIENTS
  logic [NumClients-1:0]                   burst_valid;
  logic [NumClients-1:0][  AXI_ADDR_W-1:0] burst_addr;
  logic [NumClients-1:0][   AXI_LEN_W-1:0] burst_len;
  logic [NumClients-1:0]                   burst_issue;
  logic [NumClients-1:0]                   r_valid;
  logic                                    r_err;
  // The ring client charges no job and holds no context, so its bits stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumClients-1:0]                   rd_fail_valid;
  logic [NumClients-1:0][       CTX_W-1:0] rd_fail_ctx;
  logic [NumClients-1:0][       GEN_W-1:0] rd_fail_gen;
  logic [NumClients-1:0][MAX_CONTEXTS-1:0] rd_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_err = (m_axi_rresp == AXI_RESP_SLVERR) || (m_axi_rresp == AXI_RESP_DECERR);

  for (genvar c = 0; c < NumClients; c++) begin : g_rd
    assign r_valid[c] = m_axi_rvalid && m_axi_rready && (m_axi_rid == AXI_ID_W'(unsigned'(c)));

    hbv_dma_rd #(
        .rd_req_t (rd_req_t),
        .rd_beat_t(rd_beat_t),
        .MaxReads (MaxReads),
        .Client   (hbv_client_e'(c))
    ) u_rd (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (split_valid[c]),
        .req_ready_o  (split_ready[c]),
        .req_i        (rd_req_i[c]),
        .flush_valid_i(flush_valid_i),
        .flush_ctx_i  (flush_ctx_i),
        .burst_valid_o(burst_valid[c]),
        .burst_addr_o (burst_addr[c]),
        .burst_len_o  (burst_len[c]),
        .burst_issue_i(burst_issue[c]),
        .r_valid_i    (r_valid[c]),
        .r_data_i     (m_axi_rdata),
        .r_err_i      (r_err),
        .r_last_i     (m_axi_rlast),
        .beat_valid_o (rd_beat_valid_o[c]),
        .beat_o       (rd_beat_o[c]),
        .credit_i     (rd_credit_i[c]),
        .fail_valid_o (rd_fail_valid[c]),
        .fail_ctx_o   (rd_fail_ctx[c]),
        .fail_gen_o   (rd_fail_gen[c]),
        .busy_o       (rd_busy[c])
    );
  end

  // READ ADDRESS
  logic [   OutW-1:0] rd_outstanding_q;
  logic [ClientW-1:0] ar_rr_q;
  logic [ClientW-1:0] ar_pick;
  logic               ar_pick_valid;
  logic               ar_issue;
  logic               r_done;

  always_comb begin
    ar_pick       = '0;
    ar_pick_valid = 1'b0;
    for (int unsigned k = 1; k <= NumClients; k++) begin
      logic [ClientW-1:0] c;
      int unsigned        next;
      next = 32'(ar_rr_q) + k;
      if (next >= NumClients) next = next - NumClients;
      c = ClientW'(next);
      if (32'(c) < NumClients) begin
        if (burst_valid[c] && !ar_pick_valid) begin
          ar_pick       = c;
          ar_pick_valid = 1'b1;
        end
      end
    end
  end

  assign ar_issue = ar_pick_valid && !drain_i && (!m_axi_arvalid || m_axi_arready) &&
      (rd_outstanding_q != OutW'(MaxReads));
  assign r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_comb begin
    burst_issue = '0;
    if (ar_issue) burst_issue[ar_pick] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid    <= 1'b0;
      ar_rr_q          <= '0;
      rd_outstanding_q <= '0;
    end else begin
      if (ar_issue) begin
        m_axi_arvalid <= 1'b1;
        ar_rr_q       <= ar_pick;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      rd_outstanding_q <= rd_outstanding_q + OutW'(ar_issue) - OutW'(r_done);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_issue) begin
      m_axi_arid   <= AXI_ID_W'(ar_pick);
      m_axi_araddr <= (32'(ar_pick) < NumClients) ? burst_addr[ar_pick] : '0;
      m_axi_arlen  <= (32'(ar_pick) < NumClients) ? burst_len[ar_pick] : '0;
    end
  end

  assign m_axi_arsize  = SizeBeat;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_awsize  = SizeBeat;
  assign m_axi_awburst = BurstIncr;

  // WRITES
  logic                    wr_fail_valid;
  logic [       CTX_W-1:0] wr_fail_ctx;
  logic [       GEN_W-1:0] wr_fail_gen;
  logic [MAX_CONTEXTS-1:0] wr_busy;
  logic                    wr_bus_idle;

  hbv_dma_wr #(
      .wr_req_t (wr_req_t),
      .wr_beat_t(wr_beat_t),
      .wr_rsp_t (wr_rsp_t),
      .MaxWrites(MaxWrites)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (!drain_i),
      .req_valid_i (wr_req_valid_i),
      .req_ready_o (wr_req_ready_o),
      .req_i       (wr_req_i),
      .beat_valid_i(wr_beat_valid_i),
      .beat_ready_o(wr_beat_ready_o),
      .beat_i      (wr_beat_i),
      .rsp_valid_o (wr_rsp_valid_o),
      .rsp_o       (wr_rsp_o),
      .aw_id_o     (m_axi_awid),
      .aw_addr_o   (m_axi_awaddr),
      .aw_len_o    (m_axi_awlen),
      .aw_valid_o  (m_axi_awvalid),
      .aw_ready_i  (m_axi_awready),
      .w_data_o    (m_axi_wdata),
      .w_strb_o    (m_axi_wstrb),
      .w_last_o    (m_axi_wlast),
      .w_valid_o   (m_axi_wvalid),
      .w_ready_i   (m_axi_wready),
      .b_id_i      (m_axi_bid),
      .b_resp_i    (m_axi_bresp),
      .b_valid_i   (m_axi_bvalid && m_axi_bready),
      .fail_valid_o(wr_fail_valid),
      .fail_ctx_o  (wr_fail_ctx),
      .fail_gen_o  (wr_fail_gen),
      .busy_o      (wr_busy),
      .idle_o      (wr_bus_idle)
  );

  // JOB FAILURES
  // Failures wait per context, so that several in one cycle are reported one per cycle.
  // A second failure of the same generation is redundant and is dropped.
  localparam int unsigned NumSources = 4;

  logic        [MAX_CONTEXTS-1:0] fail_pend_q;
  logic        [       GEN_W-1:0] fail_gen_q   [MAX_CONTEXTS];
  hbv_status_e                    fail_status_q[MAX_CONTEXTS];
  logic        [  NumSources-1:0] src_valid;
  logic        [       CTX_W-1:0] src_ctx      [  NumSources];
  logic        [       GEN_W-1:0] src_gen      [  NumSources];
  hbv_status_e                    src_status   [  NumSources];
  logic                           emit;
  logic        [       CTX_W-1:0] emit_ctx;

  always_comb begin
    src_valid = {
      wr_fail_valid, rd_fail_valid[CLIENT_XMD], rd_fail_valid[CLIENT_PARSE], budget_fail
    };
    src_ctx[0] = budget_ctx;
    src_gen[0] = budget_gen;
    src_status[0] = ST_BAD_LENGTH;
    src_ctx[1] = rd_fail_ctx[CLIENT_PARSE];
    src_gen[1] = rd_fail_gen[CLIENT_PARSE];
    src_status[1] = ST_BUS_ERROR;
    src_ctx[2] = rd_fail_ctx[CLIENT_XMD];
    src_gen[2] = rd_fail_gen[CLIENT_XMD];
    src_status[2] = ST_BUS_ERROR;
    src_ctx[3] = wr_fail_ctx;
    src_gen[3] = wr_fail_gen;
    src_status[3] = ST_BUS_ERROR;
  end

  always_comb begin
    emit     = 1'b0;
    emit_ctx = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (fail_pend_q[c] && !emit) begin
        emit     = 1'b1;
        emit_ctx = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_pend_q  <= '0;
      fail_valid_o <= 1'b0;
    end else begin
      fail_valid_o <= emit;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        logic pend;
        logic [GEN_W-1:0] gen;
        pend = fail_pend_q[c] && !(emit && (emit_ctx == CTX_W'(c)));
        gen  = fail_gen_q[c];
        for (int unsigned s = 0; s < NumSources; s++) begin
          if (src_valid[s] && (src_ctx[s] == CTX_W'(c)) && !(fail_pend_q[c] && (src_gen[s] == gen))) begin
            pend = 1'b1;
          end
        end
        fail_pend_q[c] <= pend;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      logic taken;
      taken = 1'b0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (src_valid[s] && (src_ctx[s] == CTX_W'(c)) && !taken &&
            !(fail_pend_q[c] && (src_gen[s] == fail_gen_q[c]))) begin
          taken = 1'b1;
          fail_gen_q[c]    <= src_gen[s];
          fail_status_q[c] <= src_status[s];
        end
      end
    end
    if (emit) begin
      fail_o        <= '0;
      fail_o.ctx    <= emit_ctx;
      fail_o.gen    <= fail_gen_q[emit_ctx];
      fail_o.status <= fail_status_q[emit_ctx];
    end
  end

  // IDLE
  logic bus_idle;  // no burst issued and unanswered on either channel

  assign bus_idle = wr_bus_idle && !m_axi_arvalid && (rd_outstanding_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o     <= '1;
      bus_idle_o <= 1'b1;
    end else begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        idle_o[c] <= (c >= Cfg.num_contexts) || !(rd_busy[CLIENT_PARSE][c] ||
            rd_busy[CLIENT_XMD][c] || wr_busy[c] || fail_pend_q[c]);
      end
      bus_idle_o <= bus_idle;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_stable(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_stable :
  assert property (p_stable(
      m_axi_arvalid,
      m_axi_arready,
      256'({
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
      })
  ));
  a_aw_stable :
  assert property (p_stable(
      m_axi_awvalid,
      m_axi_awready,
      256'({
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
      })
  ));
  a_w_stable :
  assert property (p_stable(
      m_axi_wvalid, m_axi_wready, 256'({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  ));
  a_r_never_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> m_axi_rready);
  a_b_never_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid |-> m_axi_bready);
  a_ar_pick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_pick_valid |-> 32'(ar_pick) < NumClients);
  a_reads_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_outstanding_q <= OutW'(MaxReads));
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_rvalid |-> 32'(m_axi_rid) < NumClients);
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> rd_outstanding_q != '0);
  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 4'h0}) < 13'h1000);
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen, 4'h0}) < 13'h1000);
  a_bus_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_idle |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bvalid && !m_axi_rvalid);
  a_bus_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || (rd_outstanding_q != '0) |-> !bus_idle);
  rd_req_t ring_req;
  assign ring_req = rd_req_i[CLIENT_RING];

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i[CLIENT_RING] && !rd_req_ready_o[CLIENT_RING] |=> $stable(
      ring_req
  ));
`endif

endmodule
