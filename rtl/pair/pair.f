// pair
rtl/pair/hbv_pair_pages.sv
rtl/pair/hbv_pair_microcode_pkg.sv
rtl/pair/hbv_pair.sv
