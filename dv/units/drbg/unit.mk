UNIT_TESTS += test-drbg

DRBG_BUILD = $(BUILD)/drbg
DRBG_SIM = $(DRBG_BUILD)/obj/tb_drbg

$(DRBG_SIM): dv/units/drbg/tb_drbg.sv $(RTL_FILES)
	@mkdir -p $(DRBG_BUILD)
	$(VERILATE) --top-module tb_drbg -Mdir $(DRBG_BUILD)/obj -o tb_drbg \
		rtl/pkg/hbv_pkg.sv rtl/common/hbv_sha256_round.sv -f rtl/drbg/drbg.f dv/units/drbg/tb_drbg.sv

# The known-answer package must be what its generator writes from the model today.
test-drbg: $(DRBG_SIM)
	$(PYTHON) rtl/drbg/gen_kat_pkg.py --out $(DRBG_BUILD)/hbv_drbg_kat_pkg.sv
	cmp $(DRBG_BUILD)/hbv_drbg_kat_pkg.sv rtl/drbg/hbv_drbg_kat_pkg.sv
	$(PYTHON) dv/units/drbg/drbg_vectors.py --seed $(SEED) --out $(DRBG_BUILD)
	$(DRBG_SIM) $(SIM_ARGS) +vectors=$(DRBG_BUILD)
