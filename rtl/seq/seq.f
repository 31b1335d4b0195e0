// seq
rtl/seq/hbv_seq_pkg.sv
rtl/seq/hbv_exp_rom_pkg.sv
rtl/seq/hbv_seq_core.sv
