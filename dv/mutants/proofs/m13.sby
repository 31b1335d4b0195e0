# Run in this folder: sby -f m13.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hbv_parse hbv_pkg.sv hbv_fifo.sv hbv_ram_1r1w.sv hbv_parse_engine.sv hbv_parse_out.sv hbv_parse.sv hbv_parse_m13_props.sv
hierarchy -top hbv_parse
cutpoint hbv_parse_out
prep -top hbv_parse
flatten
async2sync
dffunmap

[files]
../../../rtl/pkg/hbv_pkg.sv
../../../rtl/common/hbv_fifo.sv
../../../rtl/common/hbv_ram_1r1w.sv
../../../rtl/parse/hbv_parse_engine.sv
../../../rtl/parse/hbv_parse_out.sv
../../../rtl/parse/hbv_parse.sv
hbv_parse_m13_props.sv
