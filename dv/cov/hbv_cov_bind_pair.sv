bind hbv_pair hbv_cov_rom #(
    .Words(L_END),
    .PcW  (PC_W),
    .Unit (3)
) cov_pair_rom (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(u_core.advance),
    .pc_i     (u_core.pc)
);
