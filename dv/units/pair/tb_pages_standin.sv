// Stand-in pool-page allocator for the pairing unit test, used until the real one is in rtl/pair.
module hbv_pair_pages
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     req_valid_i,
    output logic                                     req_ready_o,
    input  hbv_page_req_t                            req_i,
    output logic                                     grant_valid_o,
    output hbv_done_t                                grant_o,
    input  logic                                     flush_valid_i,
    input  logic            [             CTX_W-1:0] flush_ctx_i,
    output hbv_page_map_t                            page_map_o,
    output hbv_page_owner_t [        POOL_PAGES-1:0] owner_o,
    output logic            [      MAX_CONTEXTS-1:0] idle_o
);

  // Grants the whole request in the cycle after it is taken when enough pages are free.
  int unsigned free_count;

  always_comb begin
    free_count = 0;
    for (int unsigned p = 0; p < POOL_PAGES; p++) if (!owner_o[p].valid) free_count++;
    req_ready_o = req_valid_i && (32'(req_i.pages) <= free_count) &&
        !(flush_valid_i && flush_ctx_i == req_i.ctx);
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) idle_o[c] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_o <= '0;
      page_map_o <= '0;
      grant_valid_o <= 1'b0;
      grant_o <= '0;
    end else begin
      grant_valid_o <= 1'b0;
      if (flush_valid_i) begin
        for (int unsigned p = 0; p < POOL_PAGES; p++) begin
          if (owner_o[p].valid && owner_o[p].ctx == flush_ctx_i) owner_o[p] <= '0;
        end
      end
      if (req_valid_i && req_ready_o) begin
        int unsigned taken;
        taken = 0;
        for (int unsigned p = 0; p < POOL_PAGES; p++) begin
          if (!owner_o[p].valid && taken < 32'(req_i.pages)) begin
            owner_o[p] <= '{valid: 1'b1, ctx: req_i.ctx, gen: req_i.gen};
            page_map_o[req_i.ctx][taken] <= PAGE_W'(p);
            taken++;
          end
        end
        grant_valid_o <= 1'b1;
        grant_o <= '{ctx: req_i.ctx, gen: req_i.gen};
      end
    end
  end

endmodule
