UNIT_TESTS += test-g1

G1_TB_FILES = rtl/pkg/hbv_pkg.sv $(shell grep -hv '^//' rtl/seq/seq.f rtl/g1/g1.f) \
	rtl/orf/hbv_const_rom.sv dv/units/map/tb_field_exec.sv dv/units/g1/tb_g1.sv

# The build is a target of its own, so that make -jN starts it with the other builds.
$(BUILD)/g1/obj/Vtb_g1: SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(BUILD)/g1/obj/Vtb_g1: $(G1_TB_FILES) dv/units/map/tb_ucode_harness.svh
	@mkdir -p $(BUILD)/g1
	$(VERILATE) -Idv/units/map --top-module tb_g1 -Mdir $(BUILD)/g1/obj $(G1_TB_FILES)

test-g1: $(BUILD)/g1/obj/Vtb_g1 dv/units/g1/gen_g1_vectors.py
	@mkdir -p $(BUILD)/g1
	$(PYTHON) dv/units/g1/gen_g1_vectors.py --out $(BUILD)/g1 --seed $(SEED)
	$(BUILD)/g1/obj/Vtb_g1 $(SIM_ARGS) +vectors=$(BUILD)/g1/g1.vectors
