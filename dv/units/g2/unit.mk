UNIT_TESTS += test-g2

G2_TB_FILES = rtl/pkg/hbv_pkg.sv $(shell grep -hv '^//' rtl/seq/seq.f rtl/g2/g2.f) \
	rtl/orf/hbv_const_rom.sv dv/units/map/tb_field_exec.sv dv/units/g2/tb_g2.sv

$(BUILD)/g2/obj/Vtb_g2: SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(BUILD)/g2/obj/Vtb_g2: $(G2_TB_FILES) dv/units/map/tb_ucode_harness.svh
	@mkdir -p $(BUILD)/g2
	$(VERILATE) -Idv/units/map --top-module tb_g2 -Mdir $(BUILD)/g2/obj $(G2_TB_FILES)

test-g2: $(BUILD)/g2/obj/Vtb_g2 dv/units/g2/gen_g2_vectors.py
	@mkdir -p $(BUILD)/g2
	$(PYTHON) dv/units/g2/gen_g2_vectors.py --out $(BUILD)/g2 --seed $(SEED)
	$(BUILD)/g2/obj/Vtb_g2 $(SIM_ARGS) +vectors=$(BUILD)/g2/g2.vectors
