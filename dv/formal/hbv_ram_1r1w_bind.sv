// Reference array bound into every hbv_ram_1r1w of the simulation.
bind hbv_ram_1r1w hbv_ram_1r1w_props #(
    .Width       (Width),
    .Depth       (Depth),
    .WriteThrough(WriteThrough),
    .NoCollision (NoCollision)
) u_ram_props (.*);
