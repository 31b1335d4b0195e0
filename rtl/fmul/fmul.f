// fmul
rtl/fmul/hbv_fmul_add.sv
rtl/fmul/hbv_fmul_kara.sv
rtl/fmul/hbv_fmul_mul.sv
rtl/fmul/hbv_fmul_lin.sv
rtl/fmul/hbv_fmul_jacobi.sv
rtl/fmul/hbv_fmul_leg.sv
rtl/fmul/hbv_fmul.sv
