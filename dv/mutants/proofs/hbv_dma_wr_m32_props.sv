// Write-queue properties of hbv_dma_wr, bound into the unit for the M32 proof.
module hbv_dma_wr_m32_props #(
    parameter int unsigned Depth = hbv_pkg::AXI_MAX_WRITES,
    parameter int unsigned PtrW = $clog2(Depth),
    parameter int unsigned BurstW = 19  // client in the top two bits
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [hbv_pkg::NUM_CLIENTS-1:0] req_valid_i,
    input logic [hbv_pkg::NUM_CLIENTS-1:0] beat_ready_o,
    input logic                            act_valid_q,
    input logic [                     1:0] act_client_q,
    input logic [                PtrW-1:0] wq_wr_ptr_q,
    input logic [                PtrW-1:0] wq_rd_ptr_q,
    input logic [                  PtrW:0] wq_count_q,
    input logic [              BurstW-1:0] wq_q        [Depth],
    input logic [              BurstW-1:0] wq_head
);

  import hbv_pkg::*;

  logic started_q = 1'b0;

  // RESET IN THE FIRST CYCLE
  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // QUEUE BOOKKEEPING
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (wq_count_q <= (PtrW + 1)'(Depth));
      assert (PtrW'(wq_wr_ptr_q - wq_rd_ptr_q) == PtrW'(wq_count_q));
    end
  end

  // NO XMD BURST
  // Neither the burst being split nor any queued burst belongs to xmd, so the write-data stage
  // never selects the xmd beat valid and never returns a beat ready to it.
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!act_valid_q || act_client_q != 2'(CLIENT_XMD));
      for (int unsigned i = 0; i < Depth; i++) begin
        if (PtrW'(PtrW'(i) - wq_rd_ptr_q) < wq_count_q)
          assert (wq_q[i][BurstW-1-:2] != 2'(CLIENT_XMD));
      end
      assert (wq_count_q == '0 || wq_head[BurstW-1-:2] != 2'(CLIENT_XMD));
      assert (!beat_ready_o[CLIENT_XMD]);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q) cover (wq_count_q == (PtrW + 1)'(Depth));
  end

endmodule

bind hbv_dma_wr hbv_dma_wr_m32_props u_m32_props (.*);
