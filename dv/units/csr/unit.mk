UNIT_TESTS += test-csr

CSR_TB := dv/units/dma/axi_mem_model.sv dv/units/csr/tb_hbv_csr.sv
CSR_SIM = $(BUILD)/csr/tb_hbv_csr

$(CSR_SIM): $(CSR_TB) $(RTL_FILES)
	@mkdir -p $(BUILD)/csr
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr -o tb_hbv_csr \
		rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/dma/dma.f -f rtl/csr/csr.f $(CSR_TB) \
		> $(BUILD)/csr/build.log

test-csr: $(CSR_SIM)
	$(CSR_SIM) $(SIM_ARGS)
