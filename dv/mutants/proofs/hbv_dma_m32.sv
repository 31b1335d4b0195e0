// Memory master as the top level connects it, with the xmd write request tied low.
module hbv_dma_m32 (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,

    input  logic                  [hbv_pkg::NUM_CLIENTS-1:0] rd_req_valid_i,
    input  hbv_pkg::hbv_rd_req_t                             rd_req_i       [hbv_pkg::NUM_CLIENTS],
    input  logic                  [hbv_pkg::NUM_CLIENTS-1:0] rd_credit_i,
    input  logic                  [hbv_pkg::NUM_CLIENTS-1:0] wr_req_valid_i,
    input  hbv_pkg::hbv_wr_req_t                             wr_req_i       [hbv_pkg::NUM_CLIENTS],
    input  logic                  [hbv_pkg::NUM_CLIENTS-1:0] wr_beat_valid_i,
    input  hbv_pkg::hbv_wr_beat_t                            wr_beat_i      [hbv_pkg::NUM_CLIENTS],
    output logic                  [hbv_pkg::NUM_CLIENTS-1:0] wr_beat_ready_o,

    input logic                      budget_valid_i,
    input logic [hbv_pkg::CTX_W-1:0] budget_ctx_i,
    input logic [              31:0] budget_bytes_i,
    input logic                      flush_valid_i,
    input logic [hbv_pkg::CTX_W-1:0] flush_ctx_i,

    input logic                           m_axi_awready,
    input logic                           m_axi_wready,
    input logic [  hbv_pkg::AXI_ID_W-1:0] m_axi_bid,
    input logic [                    1:0] m_axi_bresp,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_arready,
    input logic [  hbv_pkg::AXI_ID_W-1:0] m_axi_rid,
    input logic [hbv_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                    1:0] m_axi_rresp,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid
);

  import hbv_pkg::*;

  logic [NUM_CLIENTS-1:0] write_valid;

  // The xmd beat valid stays free, so the proof covers the tie-off at 0 and the mutant's 1.
  assign write_valid = wr_req_valid_i & ~(NUM_CLIENTS'(1) << CLIENT_XMD);

  hbv_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .drain_i        (drain_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (),
      .rd_req_i       (rd_req_i),
      .rd_beat_valid_o(),
      .rd_beat_o      (),
      .rd_credit_i    (rd_credit_i),
      .wr_req_valid_i (write_valid),
      .wr_req_ready_o (),
      .wr_req_i       (wr_req_i),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_ready_o(wr_beat_ready_o),
      .wr_beat_i      (wr_beat_i),
      .wr_rsp_valid_o (),
      .wr_rsp_o       (),
      .fail_valid_o   (),
      .fail_o         (),
      .budget_valid_i (budget_valid_i),
      .budget_ctx_i   (budget_ctx_i),
      .budget_bytes_i (budget_bytes_i),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .idle_o         (),
      .bus_idle_o     (),
      .m_axi_awid     (),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awvalid  (),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_wvalid   (),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arvalid  (),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   ()
  );

endmodule
