// orf
rtl/orf/hbv_const_rom.sv
rtl/orf/hbv_orf_read.sv
rtl/orf/hbv_orf_const.sv
rtl/orf/hbv_orf_lb.sv
rtl/orf/hbv_orf_pair.sv
rtl/orf/hbv_orf.sv
