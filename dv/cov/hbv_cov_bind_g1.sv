bind hbv_g1 hbv_cov_rom #(
    .Words(L_END),
    .PcW  (PC_W),
    .Unit (2)
) cov_g1_rom (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(u_core.advance),
    .pc_i     (u_core.pc)
);
