// Reference queue bound into every hbv_fifo of the simulation.
bind hbv_fifo hbv_fifo_props #(
    .data_t(data_t),
    .Depth (Depth)
) u_fifo_props (.*);
