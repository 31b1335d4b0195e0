# hbv_dma, 3 clients, 2 read and 2 write bursts outstanding, requests of up to 4,096 bytes to read and 256 to write
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 11
timeout 600

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_dma_formal rtl/pkg/hbv_pkg.sv -f rtl/dma/dma.f formal/hbv_dma_props.sv formal/hbv_dma_formal.sv
prep -top hbv_dma_formal
prove: delete hbv_dma_formal/u_props.f_read_client hbv_dma_formal/u_props.f_write_client
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
