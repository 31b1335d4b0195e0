// Completion and abort checks bound into hbv_jobs.
bind hbv_jobs hbv_jobs_props #(
    .NumCtx    (Cfg.num_contexts),
    .HasPairing(Cfg.has_pairing),
    .HasG1     (Cfg.has_g1),
    .NumPairs  (Cfg.num_pairs)
) u_jobs_props (.*);
