// dma
