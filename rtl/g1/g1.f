// g1
rtl/g1/hbv_g1_microcode_pkg.sv
rtl/g1/hbv_g1.sv
