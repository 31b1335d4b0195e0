UNIT_TESTS += test-fmul

FMUL_BUILD = $(BUILD)/fmul
FMUL_SIM = $(FMUL_BUILD)/obj/tb_hbv_fmul

# The build costs as much more at -O1 as the run saves, and a mutant row, whose build comes
# mostly from the compiler cache, runs several times faster.
$(FMUL_SIM): SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(FMUL_SIM): dv/units/fmul/tb_hbv_fmul.sv $(RTL_FILES)
	@mkdir -p $(FMUL_BUILD)
	$(VERILATE) --top-module tb_hbv_fmul -Mdir $(FMUL_BUILD)/obj -o tb_hbv_fmul \
		rtl/pkg/hbv_pkg.sv -f rtl/fmul/fmul.f dv/units/fmul/tb_hbv_fmul.sv > $(FMUL_BUILD)/build.log

test-fmul: $(FMUL_SIM)
	$(PYTHON) dv/units/fmul/gen_vectors.py --out $(FMUL_BUILD)/vectors --seed $(SEED)
	$(FMUL_SIM) $(SIM_ARGS) +vectors=$(FMUL_BUILD)/vectors
