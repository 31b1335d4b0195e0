// Completion and abort checks bound into hbv_jobs.
bind hbv_jobs hbv_jobs_props #(
    .NumCtx(Cfg.num_contexts)
) u_jobs_props (.*);
