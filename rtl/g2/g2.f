// g2
rtl/g2/hbv_g2.sv
