// drbg
rtl/drbg/hbv_drbg_kat_pkg.sv
rtl/drbg/hbv_drbg.sv
