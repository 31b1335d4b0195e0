// map
rtl/map/hbv_map.sv
