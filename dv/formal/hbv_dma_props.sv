// Port checks of the memory master hbv_dma: outstanding bursts, BUS_IDLE, 4 KiB pages and the
// routing of read data and write responses to their clients.
module hbv_dma_props
  import hbv_pkg::*;
#(
    parameter int unsigned CountW = 8,
    parameter int unsigned MaxReads = AXI_MAX_READS,
    parameter int unsigned MaxWrites = AXI_MAX_WRITES,
    parameter bit StampedData = 1'b1  // read data bytes carry the burst ID
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [NUM_CLIENTS-1:0]       wr_req_valid_i,
    input logic [NUM_CLIENTS-1:0]       wr_req_ready_o,
    input logic [NUM_CLIENTS-1:0]       rd_beat_valid_o,
    input hbv_rd_beat_t                 rd_beat_o         [NUM_CLIENTS],
    input logic [NUM_CLIENTS-1:0]       wr_rsp_valid_o,
    input hbv_wr_rsp_t                  wr_rsp_o,
    input logic                         bus_idle_o,
    input logic [AXI_ID_W-1:0]          m_axi_awid,
    input logic [AXI_ADDR_W-1:0]        m_axi_awaddr,
    input logic [AXI_LEN_W-1:0]         m_axi_awlen,
    input logic [2:0]                   m_axi_awsize,
    input logic [1:0]                   m_axi_awburst,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [AXI_DATA_W-1:0]        m_axi_wdata,
    input logic [AXI_STRB_W-1:0]        m_axi_wstrb,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic [AXI_ID_W-1:0]          m_axi_bid,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic [AXI_ID_W-1:0]          m_axi_arid,
    input logic [AXI_ADDR_W-1:0]        m_axi_araddr,
    input logic [AXI_LEN_W-1:0]         m_axi_arlen,
    input logic [2:0]                   m_axi_arsize,
    input logic [1:0]                   m_axi_arburst,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic [AXI_ID_W-1:0]          m_axi_rid,
    input logic [AXI_DATA_W-1:0]        m_axi_rdata,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready
);

  // Where the memory stamps every byte of a read burst with the burst's ID, a byte that reaches
  // the wrong client is seen at once. The unit testbench returns memory contents instead and
  // compares them itself, so there only the client field of each beat is checked here.
  function automatic logic [7:0] id_byte(logic [AXI_ID_W-1:0] id);
    return {4'hA, id};
  endfunction

  // OUTSTANDING BURSTS
  logic [CountW-1:0]                  reads_q;
  logic [CountW-1:0]                  writes_q;
  logic [NUM_CLIENTS-1:0][CountW-1:0] client_writes_q;  // write requests taken, not answered

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q         <= '0;
      writes_q        <= '0;
      client_writes_q <= '0;
    end else begin
      reads_q <= reads_q + CountW'(m_axi_arvalid && m_axi_arready)
          - CountW'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_q <= writes_q + CountW'(m_axi_awvalid && m_axi_awready)
          - CountW'(m_axi_bvalid && m_axi_bready);
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        client_writes_q[c] <= client_writes_q[c] + CountW'(wr_req_valid_i[c] && wr_req_ready_o[c])
            - CountW'(wr_rsp_valid_o[c]);
      end
    end
  end

  // BUS IDLE
  // A burst is on the bus from the cycle its address is presented until its last R beat or its
  // B response. BUS_IDLE follows that one cycle later.
  logic port_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_idle_q <= 1'b1;
    end else begin
      port_idle_q <= (reads_q == '0) && (writes_q == '0) && !m_axi_arvalid && !m_axi_awvalid;
    end
  end

  // ROUTING
  logic [NUM_CLIENTS-1:0] beat_bytes_ok;
  logic [NUM_CLIENTS-1:0] response_ok;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      beat_bytes_ok[c] = rd_beat_o[c].client == hbv_client_e'(c);
      for (int unsigned b = 0; b < AXI_STRB_W; b++) begin
        if (StampedData && b < 32'(rd_beat_o[c].bytes) && rd_beat_o[c].data[8*b+:8] != id_byte(AXI_ID_W'(c)))
          beat_bytes_ok[c] = 1'b0;
      end
      response_ok[c] = wr_rsp_o.client == hbv_client_e'(c) && client_writes_q[c] != '0;
    end
  end

  // PAGES
  logic ar_in_page;
  logic aw_in_page;

  assign ar_in_page = 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 4'h0}) < 13'h1000 &&
      m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01;
  assign aw_in_page = 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen, 4'h0}) < 13'h1000 &&
      m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01;

  // PROPERTIES
  // Limits of the memory port in the interface specification, Ports section.
`ifdef FORMAL
  f_reads_outstanding : assert property (@(posedge clk_i)
      !rst_ni || reads_q <= CountW'(MaxReads));
  f_writes_outstanding : assert property (@(posedge clk_i)
      !rst_ni || writes_q <= CountW'(MaxWrites));
  f_ar_page : assert property (@(posedge clk_i) !rst_ni || !m_axi_arvalid || ar_in_page);
  f_aw_page : assert property (@(posedge clk_i) !rst_ni || !m_axi_awvalid || aw_in_page);
  f_bus_idle : assert property (@(posedge clk_i) !rst_ni || bus_idle_o == port_idle_q);
  f_read_client : assert property (@(posedge clk_i)
      !rst_ni || (rd_beat_valid_o & ~beat_bytes_ok) == '0);
  f_write_client : assert property (@(posedge clk_i)
      !rst_ni || (wr_rsp_valid_o & ~response_ok) == '0);
`else
  a_reads_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_q <= CountW'(MaxReads));
  a_writes_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      writes_q <= CountW'(MaxWrites));
  a_ar_page : assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid |-> ar_in_page);
  a_aw_page : assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid |-> aw_in_page);
  a_bus_idle : assert property (@(posedge clk_i) disable iff (!rst_ni) bus_idle_o == port_idle_q);
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_read_client : assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_beat_valid_o[c] |-> beat_bytes_ok[c]);
    a_write_client : assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_rsp_valid_o[c] |-> response_ok[c]);
  end
`endif

endmodule
