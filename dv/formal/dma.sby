# hbv_dma, 3 clients, requests of up to 4,096 bytes to read and 256 to write
[options]
mode bmc
depth 20
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_dma_formal rtl/pkg/hbv_pkg.sv rtl/dma/hbv_dma_rd.sv rtl/dma/hbv_dma_wr.sv rtl/dma/hbv_dma.sv formal/hbv_dma_props.sv formal/hbv_dma_formal.sv
prep -top hbv_dma_formal
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
