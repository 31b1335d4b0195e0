// top
rtl/top/hbv_top.sv
