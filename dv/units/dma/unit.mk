UNIT_TESTS += test-dma

DMA_TB := dv/units/dma/axi_mem_model.sv dv/units/dma/tb_hbv_dma.sv

test-dma:
	@mkdir -p $(BUILD)/dma
	$(VERILATE) --top-module tb_hbv_dma -Mdir $(BUILD)/dma -o tb_hbv_dma \
		rtl/pkg/hbv_pkg.sv -f rtl/dma/dma.f $(DMA_TB) > $(BUILD)/dma/build.log
	$(BUILD)/dma/tb_hbv_dma $(SIM_ARGS)
