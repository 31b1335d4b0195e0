// Proof harness of hbv_dma: three clients and an AXI4 memory that answers in ID order.
module hbv_dma_formal
  import hbv_pkg::*;
#(
    parameter int unsigned MaxReads  = 2,
    parameter int unsigned MaxWrites = 2
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   drain_i,
    input logic [NUM_CLIENTS-1:0]                 rd_req_valid_i,
    input hbv_rd_req_t [NUM_CLIENTS-1:0]          rd_req_i,
    input logic [NUM_CLIENTS-1:0]                 rd_credit_i,
    input logic [NUM_CLIENTS-1:0]                 wr_req_valid_i,
    input hbv_wr_req_t [NUM_CLIENTS-1:0]          wr_req_i,
    input logic [NUM_CLIENTS-1:0]                 wr_beat_valid_i,
    input logic [NUM_CLIENTS-1:0][AXI_DATA_W-1:0] wr_beat_data_i,
    input logic                                   budget_valid_i,
    input logic [CTX_W-1:0]                       budget_ctx_i,
    input logic [31:0]                            budget_bytes_i,
    input logic                                   flush_valid_i,
    input logic [CTX_W-1:0]                       flush_ctx_i,
    input logic                                   m_axi_awready,
    input logic                                   m_axi_wready,
    input logic [AXI_ID_W-1:0]                    m_axi_bid,
    input logic [1:0]                             m_axi_bresp,
    input logic                                   m_axi_bvalid,
    input logic                                   m_axi_arready,
    input logic [AXI_ID_W-1:0]                    m_axi_rid,
    input logic [1:0]                             m_axi_rresp,
    input logic                                   m_axi_rvalid
);

  localparam int unsigned BurstDepth = MaxReads + 1;
  localparam int unsigned WriteDepth = MaxWrites + 1;

  // DUT PORTS
  hbv_rd_req_t  rd_req     [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] rd_req_ready;
  logic [NUM_CLIENTS-1:0] rd_beat_valid;
  hbv_rd_beat_t rd_beat    [NUM_CLIENTS];
  hbv_wr_req_t  wr_req     [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] wr_req_ready;
  hbv_wr_beat_t wr_beat    [NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] wr_beat_ready;
  logic [NUM_CLIENTS-1:0] wr_rsp_valid;
  hbv_wr_rsp_t  wr_rsp;
  logic         fail_valid;
  hbv_fail_t    fail;
  logic [MAX_CONTEXTS-1:0] idle;
  logic         bus_idle;

  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic                  rlast;
  logic                  rready;

  // MEMORY MODEL
  // Read bursts of each ID are answered in order, with every data byte stamped with the ID.
  // Write responses of an ID follow the last W beat of one of its bursts.
  logic [NUM_CLIENTS-1:0][BurstDepth-1:0][AXI_LEN_W-1:0] rd_len_q;
  logic [NUM_CLIENTS-1:0][3:0]                           rd_count_q;
  logic [NUM_CLIENTS-1:0][AXI_LEN_W-1:0]                 rd_beat_q;
  logic [WriteDepth-1:0][AXI_ID_W-1:0]                   aw_id_q;
  logic [3:0]                                            aw_count_q;
  logic [NUM_CLIENTS-1:0][3:0]                           b_due_q;

  // CLIENT MODEL
  logic [NUM_CLIENTS-1:0][4:0]  credits_owed_q;  // beats delivered, credit not yet returned
  logic [NUM_CLIENTS-1:0][8:0]  wr_beats_owed_q;
  logic [NUM_CLIENTS-1:0]       rd_held_q;
  logic [NUM_CLIENTS-1:0]       wr_held_q;
  logic [NUM_CLIENTS-1:0]       beat_held_q;
  hbv_rd_req_t [NUM_CLIENTS-1:0] rd_prev_q;
  hbv_wr_req_t [NUM_CLIENTS-1:0] wr_prev_q;
  hbv_wr_beat_t [NUM_CLIENTS-1:0] beat_prev_q;
  logic                         started_q = 1'b0;

  logic rd_done;
  logic wlast_taken;

  assign rd_done = m_axi_rvalid && rready && rlast;
  assign wlast_taken = wvalid && m_axi_wready && wlast;
  assign rlast = m_axi_rid < AXI_ID_W'(NUM_CLIENTS) &&
      rd_beat_q[m_axi_rid[1:0]] == rd_len_q[m_axi_rid[1:0]][0];
  assign rdata = {AXI_STRB_W{4'hA, m_axi_rid}};

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_len_q        <= '0;
      rd_count_q      <= '0;
      rd_beat_q       <= '0;
      aw_id_q         <= '0;
      aw_count_q      <= '0;
      b_due_q         <= '0;
      credits_owed_q  <= '0;
      wr_beats_owed_q <= '0;
      rd_held_q       <= '0;
      wr_held_q       <= '0;
      beat_held_q     <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_CLIENTS; i++) begin
        logic [3:0] count;
        count = rd_count_q[i];
        if (m_axi_rvalid && rready && m_axi_rid == AXI_ID_W'(i)) begin
          rd_beat_q[i] <= rlast ? '0 : rd_beat_q[i] + 1'b1;
          if (rlast) begin
            for (int unsigned k = 0; k + 1 < BurstDepth; k++) rd_len_q[i][k] <= rd_len_q[i][k+1];
            count = count - 1'b1;
          end
        end
        if (arvalid && m_axi_arready && arid == AXI_ID_W'(i)) begin
          rd_len_q[i][count] <= arlen;
          count = count + 1'b1;
        end
        rd_count_q[i] <= count;

        b_due_q[i] <= b_due_q[i] + 4'(wlast_taken && aw_id_q[0] == AXI_ID_W'(i))
            - 4'(m_axi_bvalid && bready && m_axi_bid == AXI_ID_W'(i));

        credits_owed_q[i] <= credits_owed_q[i] + 5'(rd_beat_valid[i]) - 5'(rd_credit_i[i]);
        if (wr_req_valid_i[i] && wr_req_ready[i]) begin
          wr_beats_owed_q[i] <= 9'((14'(wr_req_i[i].len) + 14'd15) >> 4);
        end else if (wr_beat_valid_i[i] && wr_beat_ready[i]) begin
          wr_beats_owed_q[i] <= wr_beats_owed_q[i] - 1'b1;
        end
        rd_held_q[i]   <= rd_req_valid_i[i] && !rd_req_ready[i];
        wr_held_q[i]   <= wr_req_valid_i[i] && !wr_req_ready[i];
        beat_held_q[i] <= wr_beat_valid_i[i] && !wr_beat_ready[i];
      end

      begin
        logic [3:0] count;
        count = aw_count_q;
        if (wlast_taken) begin
          for (int unsigned k = 0; k + 1 < WriteDepth; k++) aw_id_q[k] <= aw_id_q[k+1];
          count = count - 1'b1;
        end
        if (awvalid && m_axi_awready) begin
          aw_id_q[count] <= awid;
          count = count + 1'b1;
        end
        aw_count_q <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_prev_q   <= rd_req_i;
    wr_prev_q   <= wr_req_i;
    for (int unsigned i = 0; i < NUM_CLIENTS; i++) beat_prev_q[i] <= wr_beat[i];
  end

  // ENVIRONMENT
  always_comb begin
    if (!started_q) assume (!rst_ni);

    // memory
    if (m_axi_rvalid) assume (m_axi_rid < AXI_ID_W'(NUM_CLIENTS) && rd_count_q[m_axi_rid[1:0]] != '0);
    if (m_axi_bvalid) assume (m_axi_bid < AXI_ID_W'(NUM_CLIENTS) && b_due_q[m_axi_bid[1:0]] != '0);
    if (wvalid && m_axi_wready && wlast) assume (aw_count_q != '0);

    for (int unsigned i = 0; i < NUM_CLIENTS; i++) begin
      // read clients
      if (rd_req_valid_i[i]) begin
        assume (rd_req_i[i].client == hbv_client_e'(i));
        assume (rd_req_i[i].len != '0 && rd_req_i[i].len <= MSG_LEN_W'(MSG_MAX_BYTES));
      end
      if (rd_held_q[i]) assume (rd_req_valid_i[i] && rd_req_i[i] == rd_prev_q[i]);
      if (rd_credit_i[i]) assume (credits_owed_q[i] != '0);

      // write clients, one request at a time, its beats packed from the first byte
      if (wr_req_valid_i[i]) begin
        assume (wr_req_i[i].client == hbv_client_e'(i));
        assume (wr_req_i[i].len != '0 && wr_req_i[i].len <= MSG_LEN_W'(256));
        assume (wr_beats_owed_q[i] == '0);
      end
      if (wr_held_q[i]) assume (wr_req_valid_i[i] && wr_req_i[i] == wr_prev_q[i]);
      if (wr_beat_valid_i[i]) assume (wr_beats_owed_q[i] != '0);
      if (beat_held_q[i]) assume (wr_beat_valid_i[i] && wr_beat[i] == beat_prev_q[i]);
    end
  end

  // REACHED STATES
  // Reads and writes of the parse client complete within the depth of the check.
  c_read_beat : cover property (@(posedge clk_i) rst_ni && rd_beat_valid[CLIENT_PARSE]);
  c_write_response : cover property (@(posedge clk_i) rst_ni && wr_rsp_valid[CLIENT_PARSE]);
  // A burst waits at each limit.
  c_reads_full : cover property (@(posedge clk_i)
      rst_ni && u_props.reads_q == 8'(MaxReads) && u_dma.ar_pick_valid);
  c_writes_full : cover property (@(posedge clk_i)
      rst_ni && u_props.writes_q == 8'(MaxWrites) && u_dma.u_wr.act_valid_q);
  // A write request held by DRAIN leaves the bus idle.
  c_drain_held_write : cover property (@(posedge clk_i)
      rst_ni && drain_i && u_dma.u_wr.act_valid_q && bus_idle);

  for (genvar i = 0; i < NUM_CLIENTS; i++) begin : g_client
    assign rd_req[i]       = rd_req_i[i];
    assign wr_req[i]       = wr_req_i[i];
    assign wr_beat[i].data = wr_beat_data_i[i];
    assign wr_beat[i].last = wr_beats_owed_q[i] == 9'd1;
  end

  hbv_dma #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .drain_i        (drain_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .rd_credit_i    (rd_credit_i),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .fail_valid_o   (fail_valid),
      .fail_o         (fail),
      .budget_valid_i (budget_valid_i),
      .budget_ctx_i   (budget_ctx_i),
      .budget_bytes_i (budget_bytes_i),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .idle_o         (idle),
      .bus_idle_o     (bus_idle),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (rready)
  );

  hbv_dma_props #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .bus_idle_o     (bus_idle),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (rdata),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (rready)
  );

endmodule
