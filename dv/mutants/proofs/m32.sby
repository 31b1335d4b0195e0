# Run in this folder: sby -f m32.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hbv_dma_m32 hbv_pkg.sv hbv_dma_rd.sv hbv_dma_wr.sv hbv_dma.sv hbv_dma_m32.sv hbv_dma_wr_m32_props.sv
prep -top hbv_dma_m32
flatten
async2sync
dffunmap

[files]
../../../rtl/pkg/hbv_pkg.sv
../../../rtl/dma/hbv_dma_rd.sv
../../../rtl/dma/hbv_dma_wr.sv
../../../rtl/dma/hbv_dma.sv
hbv_dma_m32.sv
hbv_dma_wr_m32_props.sv
