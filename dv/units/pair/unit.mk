UNIT_TESTS += test-pair

PAIR_TB_FILES = rtl/pkg/hbv_pkg.sv $(shell grep -hv '^//' rtl/seq/seq.f rtl/pair/pair.f) \
	rtl/orf/hbv_const_rom.sv dv/units/map/tb_field_exec.sv dv/units/pair/tb_pair.sv

# The build is a target of its own, so that make -jN starts it with the other builds.
$(BUILD)/pair/obj/Vtb_pair: SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(BUILD)/pair/obj/Vtb_pair: $(PAIR_TB_FILES) dv/units/map/tb_ucode_harness.svh
	@mkdir -p $(BUILD)/pair
	$(VERILATE) -Idv/units/map --top-module tb_pair -Mdir $(BUILD)/pair/obj $(PAIR_TB_FILES)

# The 128-pair cases take the whole pool, so they run after the others on one context.
test-pair: $(BUILD)/pair/obj/Vtb_pair dv/units/pair/gen_pair_vectors.py
	@mkdir -p $(BUILD)/pair
	$(PYTHON) dv/units/pair/gen_pair_vectors.py --out $(BUILD)/pair/short --seed $(SEED)
	$(PYTHON) dv/units/pair/gen_pair_vectors.py --out $(BUILD)/pair/long --seed $(SEED) --long
	$(BUILD)/pair/obj/Vtb_pair $(SIM_ARGS) +vectors=$(BUILD)/pair/short +flush
	$(BUILD)/pair/obj/Vtb_pair $(SIM_ARGS) +vectors=$(BUILD)/pair/long +workers=1
