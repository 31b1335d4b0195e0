// Proof harness of hbv_pair_pages at three contexts: requests as the job table makes them.
module hbv_pair_pages_formal
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx    = 3,
    parameter int unsigned HoldLimit = 1  // cycles from grant to flush, H of the bound
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              req_valid_i,
    input hbv_page_req_t     req_i,
    input logic              flush_valid_i,
    input logic [CTX_W-1:0]  flush_ctx_i
);

  localparam hbv_cfg_t Cfg = '{
      num_contexts: NumCtx,
      num_pairs: 128,
      has_pairing: 1'b1,
      has_g1: 1'b1
  };

  logic                              req_ready;
  logic                              grant_valid;
  hbv_done_t                         grant;
  hbv_page_map_t                     page_map;
  hbv_page_owner_t [POOL_PAGES-1:0]  owner;
  logic [MAX_CONTEXTS-1:0]           idle;
  logic                              started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  // ENVIRONMENT
  // A job asks once, for 1 to 16 pages, while it holds none and waits for none, and it ends
  // within HoldLimit cycles of its grant.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (req_valid_i) begin
      assume (32'(req_i.ctx) < NumCtx);
      assume (req_i.pages != '0 && 32'(req_i.pages) <= POOL_PAGES);
      assume (u_props.idle_model[req_i.ctx]);
    end
    if (flush_valid_i) assume (32'(flush_ctx_i) < NumCtx);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (u_props.held_q[c] != '0 && 32'(u_props.hold_age_q[c]) >= HoldLimit) begin
        assume (flush_valid_i && flush_ctx_i == CTX_W'(c));
      end
    end
  end

  hbv_pair_pages #(
      .Cfg(Cfg)
  ) u_pages (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .page_map_o   (page_map),
      .owner_o      (owner),
      .idle_o       (idle)
  );

  hbv_pair_pages_props #(
      .NumCtx(NumCtx),
      .TimeW (5)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .page_map_o   (page_map),
      .owner_o      (owner),
      .idle_o       (idle)
  );

endmodule
