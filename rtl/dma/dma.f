// dma
rtl/dma/hbv_dma_rd.sv
rtl/dma/hbv_dma_wr.sv
rtl/dma/hbv_dma.sv
