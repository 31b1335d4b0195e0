// Operand and progress checks bound into hbv_sched.
bind hbv_sched hbv_sched_props #(
    .NumCtx      (Cfg.num_contexts),
    .WriteThrough(WriteThrough),
    .AgeLimit    (AgeLimit),
    .HoldLimit   (HoldLimit),
    .MulLat      (MulLat),
    .LinLat      (LinLat)
) u_sched_props (.*);
