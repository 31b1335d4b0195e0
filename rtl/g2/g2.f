// g2
rtl/g2/hbv_g2_microcode_pkg.sv
rtl/g2/hbv_g2.sv
