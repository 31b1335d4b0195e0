// parse
rtl/parse/hbv_parse_engine.sv
rtl/parse/hbv_parse_out.sv
rtl/parse/hbv_parse.sv
