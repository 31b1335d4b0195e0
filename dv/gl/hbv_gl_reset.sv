// Reset of a gate-level netlist from unknown state: every control output is known after reset.
module hbv_gl_reset;
  import hbv_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                   s_axil_awvalid = 1'b0;
  logic                   s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [            3:0] s_axil_wstrb = '0;
  logic                   s_axil_wvalid = 1'b0;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready = 1'b1;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic                   s_axil_arvalid = 1'b0;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready = 1'b1;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [  AXI_LEN_W-1:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready = 1'b1;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready = 1'b1;
  logic [   AXI_ID_W-1:0] m_axi_bid = '0;
  logic [            1:0] m_axi_bresp = '0;
  logic                   m_axi_bvalid = 1'b0;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [  AXI_LEN_W-1:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready = 1'b1;
  logic [   AXI_ID_W-1:0] m_axi_rid = '0;
  logic [ AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [            1:0] m_axi_rresp = '0;
  logic                   m_axi_rlast = 1'b0;
  logic                   m_axi_rvalid = 1'b0;
  logic                   m_axi_rready;
  logic                   irq;

  hbv_top dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq_o         (irq)
  );

  always #1.25 clk = ~clk;

  // CONTROL OUTPUTS
  // The handshake of each channel, the write burst end and the interrupt. Burst fields travel with
  // their valid, so they are checked only while it is high.
  wire [12:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq,
    m_axi_awvalid && $isunknown({m_axi_awid, m_axi_awlen, m_axi_awsize, m_axi_awburst}),
    m_axi_arvalid && $isunknown({m_axi_arid, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  };

  int unsigned errors = 0;

  initial begin
    rst_n = 1'bx;
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    check("in reset");
    @(negedge clk) rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1 check($sformatf("cycle %0d after reset", cycle));
    end
    if (errors > 0) $fatal(1, "%0d cycles with an unknown control output", errors);
    $display("every control output known in reset and for %0d cycles after it", CHECK_CYCLES);
    $finish;
  end

  task automatic check(string when);
    if ($isunknown(control)) begin
      errors++;
      $error("%s: unknown control output, %b", when, control);
    end
  endtask

  // Cycle watchdog
  initial begin
    repeat (RESET_CYCLES + CHECK_CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog: the check did not finish");
  end
endmodule
