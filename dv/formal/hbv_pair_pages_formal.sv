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

  // STATE INVARIANTS
  // The allocator's registers follow the request-order model, so that induction closes. They
  // name internal registers and serve the full proof only.
`ifdef PAGES_INVARIANTS
  logic [PAGE_COUNT_W+4-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int unsigned c = 0; c < NumCtx; c++) held_total += (PAGE_COUNT_W + 4)'(u_props.held_q[c]);
  end

  always @(posedge clk_i) begin
    if (rst_ni && !u_props.started_q) begin
      assert (u_props.waiting_q == '0 && u_props.held_q == '0 && u_props.headed_q == '0);
      assert (u_props.hold_age_q == '0 && u_props.hold_max_q == '0);
      assert (u_pages.waiting_q == '0 && u_pages.held_count_q == '0);
      assert (u_pages.free_count_q == PAGE_COUNT_W'(POOL_PAGES));
      for (int unsigned p = 0; p < POOL_PAGES; p++) assert (!u_pages.owner_q[p].valid);
    end
    if (u_props.check) begin
      assert (u_pages.ready_q);
      assert (32'(held_total) <= POOL_PAGES);
      assert (32'(u_pages.free_count_q) + 32'(held_total) == POOL_PAGES);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        begin
          assert (u_pages.waiting_q[c] == u_props.waiting_q[c]);
          assert (u_pages.held_count_q[c] == u_props.held_q[c]);
          assert (!(u_props.waiting_q[c] && u_props.held_q[c] != '0));
          assert (32'(u_props.held_q[c]) <= POOL_PAGES);
          assert (!u_props.older_q[c][c]);
          if (u_props.waiting_q[c]) begin
            assert ((u_pages.older_q[c] & u_pages.waiting_q) ==
                    MAX_CONTEXTS'(u_props.older_q[c] & u_props.waiting_q));
            assert (u_pages.wait_gen_q[c] == u_props.wait_gen_q[c]);
            assert (u_pages.wait_pages_q[c] == u_props.wait_pages_q[c]);
            assert (u_props.wait_pages_q[c] != '0 && 32'(u_props.wait_pages_q[c]) <= POOL_PAGES);
          end
          for (int unsigned d = 0; d < NumCtx; d++) begin
            if (c != d && u_props.waiting_q[c] && u_props.waiting_q[d]) begin
              assert (u_pages.older_q[c][d] == u_props.older_q[c][d]);
              assert (u_props.older_q[c][d] != u_props.older_q[d][c]);
              for (int unsigned e = 0; e < NumCtx; e++) begin
                if (u_props.waiting_q[e] && e != c && e != d) begin
                  assert (!(u_props.older_q[c][d] && u_props.older_q[d][e] &&
                            u_props.older_q[e][c]));
                end
              end
            end
          end
        end
      end
    end
  end
`endif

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

  // REACHED STATES
  // A request granted after waiting behind another, and a whole pool in use.
  c_granted_behind : cover property (@(posedge clk_i)
      u_props.check && grant_valid && u_props.headed_q[grant.ctx] != '0);
  c_pool_full : cover property (@(posedge clk_i) u_props.check && owner[0].valid && owner[15].valid &&
      owner[0].ctx != owner[15].ctx);

endmodule
