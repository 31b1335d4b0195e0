UNIT_TESTS += test-csr

CSR_TB := dv/units/dma/axi_mem_model.sv dv/units/csr/tb_hbv_csr.sv
CSR_RTL := rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/dma/dma.f -f rtl/csr/csr.f

# The DST slots run once in flops and once in the register-file macros.
test-csr:
	@mkdir -p $(BUILD)/csr $(BUILD)/csr_macros
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr -o tb_hbv_csr $(CSR_RTL) $(CSR_TB) \
		> $(BUILD)/csr/build.log
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr_macros -o tb_hbv_csr \
		+define+HBV_RAM_MACROS -f rtl/common/sim/macros.f $(CSR_RTL) $(CSR_TB) \
		> $(BUILD)/csr_macros/build.log
	$(BUILD)/csr/tb_hbv_csr $(SIM_ARGS)
	@echo "register slave, arrays in macros"
	$(BUILD)/csr_macros/tb_hbv_csr $(SIM_ARGS)
