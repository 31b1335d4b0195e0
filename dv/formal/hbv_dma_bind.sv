// Port checks bound into hbv_dma. The unit testbench returns memory contents, not stamped bytes.
bind hbv_dma hbv_dma_props #(
    .MaxReads   (MaxReads),
    .MaxWrites  (MaxWrites),
    .StampedData(1'b0)
) u_dma_props (.*);
