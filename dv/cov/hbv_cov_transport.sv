module hbv_cov_transport
  import hbv_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [MAX_CONTEXTS*GEN_W-1:0]         ctx_gen_i,
    input hbv_page_owner_t [POOL_PAGES-1:0]      page_owner_i,
    input logic                                  store_i,      // column 0 register holds a STORE
    input logic [CTX_W-1:0]                      store_ctx_i,
    input logic [GEN_W-1:0]                      store_gen_i,
    input logic [PAIR_SLOT_W-1:0]                store_slot_i,
    input logic                                  we_i
);

  logic            current;
  logic            pool;
  hbv_page_owner_t owner;

  assign current = store_gen_i == ctx_gen_i[store_ctx_i*GEN_W+:GEN_W];
  assign pool    = 32'(store_slot_i) >= POOL_BASE;
  assign owner   = page_owner_i[PAGE_W'((32'(store_slot_i) - POOL_BASE) / PAGE_PAIRS)];

  // STORE OF AN ENDED JOB IN TRANSPORT
  // The generation changes only at the context's next admission, so a STORE of the job that was
  // flushed still counts as current, and only the owner check stands between it and the page.
  store_page_released : cover property (@(posedge clk_i) disable iff (!rst_ni)
      store_i && pool && current && !owner.valid);
  store_page_granted : cover property (@(posedge clk_i) disable iff (!rst_ni)
      store_i && pool && current && owner.valid
          && (owner.ctx != store_ctx_i || owner.gen != store_gen_i));

  // POOL WRITE DROPPED BY THE OWNER CHECK
  pool_write_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni)
      store_i && pool && current && !we_i);

endmodule

// Only the top-level builds with a pair store take this file, so the points count top-level runs.
bind hbv_orf_pair hbv_cov_transport cov_transport (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ctx_gen_i   (ctx_gen_i),
    .page_owner_i(page_owner_i),
    .store_i     (g_column[0].store_q),
    .store_ctx_i (g_column[0].store_info_q.ctx),
    .store_gen_i (g_column[0].store_info_q.gen),
    .store_slot_i(g_column[0].store_info_q.slot),
    .we_i        (g_column[0].we)
);
