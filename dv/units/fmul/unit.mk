UNIT_TESTS += test-fmul

FMUL_BUILD = $(BUILD)/fmul

test-fmul:
	@mkdir -p $(FMUL_BUILD)
	$(PYTHON) dv/units/fmul/gen_vectors.py --out $(FMUL_BUILD)/vectors --seed $(SEED)
	$(VERILATE) --top-module tb_hbv_fmul -Mdir $(FMUL_BUILD)/obj -o tb_hbv_fmul \
		rtl/pkg/hbv_pkg.sv -f rtl/fmul/fmul.f dv/units/fmul/tb_hbv_fmul.sv > $(FMUL_BUILD)/build.log
	$(FMUL_BUILD)/obj/tb_hbv_fmul $(SIM_ARGS) +vectors=$(FMUL_BUILD)/vectors
