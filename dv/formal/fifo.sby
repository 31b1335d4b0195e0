# hbv_fifo, 8-bit data, depths 1, 3 and 4
[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -G Depth=1 --top hbv_fifo_formal rtl/common/hbv_fifo.sv formal/hbv_fifo_props.sv formal/hbv_fifo_formal.sv
depth3: read_slang -D FORMAL -G Depth=3 --top hbv_fifo_formal rtl/common/hbv_fifo.sv formal/hbv_fifo_props.sv formal/hbv_fifo_formal.sv
depth4: read_slang -D FORMAL -G Depth=4 --top hbv_fifo_formal rtl/common/hbv_fifo.sv formal/hbv_fifo_props.sv formal/hbv_fifo_formal.sv
prep -top hbv_fifo_formal
async2sync
dffunmap

[files]
rtl rtl
formal dv/formal
