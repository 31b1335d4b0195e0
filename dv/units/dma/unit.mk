UNIT_TESTS += test-dma

DMA_TB := dv/units/dma/axi_mem_model.sv dv/units/dma/tb_hbv_dma.sv
DMA_SIM = $(BUILD)/dma/tb_hbv_dma

$(DMA_SIM): $(DMA_TB) $(RTL_FILES)
	@mkdir -p $(BUILD)/dma
	$(VERILATE) --top-module tb_hbv_dma -Mdir $(BUILD)/dma -o tb_hbv_dma \
		rtl/pkg/hbv_pkg.sv -f rtl/dma/dma.f $(DMA_TB) > $(BUILD)/dma/build.log

test-dma: $(DMA_SIM)
	$(DMA_SIM) $(SIM_ARGS)
