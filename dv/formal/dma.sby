# hbv_dma, 3 clients, requests of up to 4,096 bytes to read and 256 to write
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 11
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_dma_formal rtl/pkg/hbv_pkg.sv -f rtl/dma/dma.f formal/hbv_dma_props.sv formal/hbv_dma_formal.sv
prep -top hbv_dma_formal
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
