UNIT_TESTS += test-drbg
COV_RUNS_test-drbg = 2

DRBG_BUILD = $(BUILD)/drbg
DRBG_RTL = rtl/pkg/hbv_pkg.sv rtl/common/hbv_sha256_round.sv -f rtl/drbg/drbg.f

# The default build, and the four contexts of the layout build with the random case alone
DRBG_VARIANTS = default layout
DRBG_ARGS_layout = +define+TB_CFG=hbv_pkg::HBV_CFG_LAYOUT

$(DRBG_BUILD)/%/tb_drbg: dv/units/drbg/tb_drbg.sv $(RTL_FILES)
	@mkdir -p $(DRBG_BUILD)
	$(VERILATE) --top-module tb_drbg -Mdir $(DRBG_BUILD)/$* -o tb_drbg $(DRBG_ARGS_$*) $(DRBG_RTL) \
		dv/units/drbg/tb_drbg.sv > $(DRBG_BUILD)/$*.log

# The known-answer package must be what its generator writes from the model today.
test-drbg: $(foreach variant,$(DRBG_VARIANTS),$(DRBG_BUILD)/$(variant)/tb_drbg)
	$(PYTHON) rtl/drbg/gen_kat_pkg.py --out $(DRBG_BUILD)/hbv_drbg_kat_pkg.sv
	cmp $(DRBG_BUILD)/hbv_drbg_kat_pkg.sv rtl/drbg/hbv_drbg_kat_pkg.sv
	$(PYTHON) dv/units/drbg/drbg_vectors.py --seed $(SEED) --out $(DRBG_BUILD)
	@set -e; for variant in $(DRBG_VARIANTS); do \
		echo "DRBG, $$variant build"; \
		$(DRBG_BUILD)/$$variant/tb_drbg $(SIM_ARGS) +vectors=$(DRBG_BUILD); \
	done
