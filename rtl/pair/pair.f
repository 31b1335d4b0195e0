// pair
rtl/pair/hbv_pair_pages.sv
rtl/pair/hbv_pair.sv
