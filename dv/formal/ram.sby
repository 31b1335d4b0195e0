# hbv_ram_1r1w in flops, 4 words of 8 bits, write-through and read-first
[tasks]
write_through
no_collision

[options]
mode prove

[engines]
abc pdr

[script]
write_through: read_slang -D FORMAL -G WriteThrough=1 -G NoCollision=0 --top hbv_ram_1r1w_formal rtl/common/hbv_ram_1r1w.sv formal/hbv_ram_1r1w_props.sv formal/hbv_ram_1r1w_formal.sv
no_collision: read_slang -D FORMAL -G WriteThrough=0 -G NoCollision=1 --top hbv_ram_1r1w_formal rtl/common/hbv_ram_1r1w.sv formal/hbv_ram_1r1w_props.sv formal/hbv_ram_1r1w_formal.sv
prep -top hbv_ram_1r1w_formal
memory_map
dffunmap

[files]
rtl rtl
formal dv/formal
