// g1
rtl/g1/hbv_g1.sv
