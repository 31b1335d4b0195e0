// Request-order model bound into hbv_pair_pages.
bind hbv_pair_pages hbv_pair_pages_props #(
    .NumCtx(Cfg.num_contexts)
) u_pages_props (.*);
