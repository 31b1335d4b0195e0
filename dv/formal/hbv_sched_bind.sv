// Operand and progress checks bound into hbv_sched.
bind hbv_sched hbv_sched_props #(
    .NumCtx      (Cfg.num_contexts),
    .WriteThrough(WriteThrough),
    .AgeLimit    (AgeLimit),
    .HoldLimit   (HoldLimit),
    .MulLat      (MulLat),
    .LinLat      (LinLat)
) u_sched_props (.*);
// Aging check bound into each lane arbiter of hbv_sched.
bind hbv_sched_arbiter hbv_sched_arbiter_props #(
    .Requesters(Requesters),
    .AgeLimit  (AgeLimit)
) u_arbiter_props (.*);
