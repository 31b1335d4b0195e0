UNIT_TESTS += test-csr test-csr-no-batch

CSR_TB := dv/units/dma/axi_mem_model.sv dv/units/csr/tb_hbv_csr.sv
CSR_RTL := rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/dma/dma.f -f rtl/csr/csr.f
CSR_SIM = $(BUILD)/csr/tb_hbv_csr
CSR_SIM_MACROS = $(BUILD)/csr_macros/tb_hbv_csr

$(CSR_SIM): $(CSR_TB) $(RTL_FILES)
	@mkdir -p $(BUILD)/csr
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr -o tb_hbv_csr $(CSR_RTL) $(CSR_TB) \
		> $(BUILD)/csr/build.log

# The DST slots run once in flops and once in the register-file macros.
$(CSR_SIM_MACROS): $(CSR_TB) $(RTL_FILES)
	@mkdir -p $(BUILD)/csr_macros
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr_macros -o tb_hbv_csr \
		+define+HBV_RAM_MACROS -f rtl/common/sim/macros.f $(CSR_RTL) $(CSR_TB) \
		> $(BUILD)/csr_macros/build.log

test-csr: $(CSR_SIM) $(CSR_SIM_MACROS)
	$(CSR_SIM) $(SIM_ARGS)
	@echo "register slave, arrays in macros"
	$(CSR_SIM_MACROS) $(SIM_ARGS)

# Builds without batch verification have no DRBG, and the testbench then checks its registers
# as absent.
CSR_NO_BATCH_CFGS := no_pairing no_g1
CSR_CFG_no_pairing := hbv_pkg::HBV_CFG_NO_PAIRING
CSR_CFG_no_g1 := hbv_pkg::HBV_CFG_NO_G1

$(BUILD)/csr_%/tb_hbv_csr: $(CSR_TB) $(RTL_FILES)
	@mkdir -p $(BUILD)/csr_$*
	$(VERILATE) --top-module tb_hbv_csr -Mdir $(BUILD)/csr_$* -o tb_hbv_csr \
		+define+HBV_CSR_CFG=$(CSR_CFG_$*) $(CSR_RTL) $(CSR_TB) > $(BUILD)/csr_$*/build.log

test-csr-no-batch: $(foreach cfg,$(CSR_NO_BATCH_CFGS),$(BUILD)/csr_$(cfg)/tb_hbv_csr)
	@set -e; for cfg in $(CSR_NO_BATCH_CFGS); do \
	  echo "register slave, build $$cfg"; $(BUILD)/csr_$$cfg/tb_hbv_csr $(SIM_ARGS); done
COV_RUNS_test-csr-no-batch = $(words $(CSR_NO_BATCH_CFGS))
