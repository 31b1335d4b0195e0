UNIT_TESTS += test-seq test-seq-scalar-overwrite test-map

SEQ_TB_FILES = rtl/pkg/hbv_pkg.sv $(shell grep -hv '^//' rtl/seq/seq.f) dv/units/map/tb_seq.sv
MAP_TB_FILES = rtl/pkg/hbv_pkg.sv $(shell grep -hv '^//' rtl/seq/seq.f rtl/map/map.f rtl/g2/g2.f) \
	rtl/orf/hbv_const_rom.sv dv/units/map/tb_field_exec.sv dv/units/map/tb_map.sv

$(BUILD)/seq/obj/Vtb_seq: $(SEQ_TB_FILES)
	@mkdir -p $(BUILD)/seq
	$(VERILATE) --top-module tb_seq -Mdir $(BUILD)/seq/obj $(SEQ_TB_FILES)

test-seq: $(BUILD)/seq/obj/Vtb_seq rtl/seq/gen_exp_rom.py
	$(PYTHON) rtl/seq/gen_exp_rom.py --out $(BUILD)/seq/hbv_exp_rom_pkg.sv
	cmp $(BUILD)/seq/hbv_exp_rom_pkg.sv rtl/seq/hbv_exp_rom_pkg.sv
	$(BUILD)/seq/obj/Vtb_seq $(SIM_ARGS)

# The testbench writes a scalar into a valid register, and the core's assertion must stop it. The
# run ends on the assertion, so it writes no coverage file.
COV_RUNS_test-seq-scalar-overwrite = 0
test-seq-scalar-overwrite: $(BUILD)/seq/obj/Vtb_seq dv/units/map/expect_assertion.sh
	bash dv/units/map/expect_assertion.sh $(BUILD)/seq/scalar_overwrite.log \
		tb_seq.u_scalar2.a_scalar_write_invalid $(BUILD)/seq/obj/Vtb_seq $(SIM_ARGS) +scalar_overwrite

$(BUILD)/map/obj/Vtb_map: SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(BUILD)/map/obj/Vtb_map: $(MAP_TB_FILES) dv/units/map/tb_ucode_harness.svh
	@mkdir -p $(BUILD)/map
	$(VERILATE) -Idv/units/map --top-module tb_map -Mdir $(BUILD)/map/obj $(MAP_TB_FILES)

test-map: $(BUILD)/map/obj/Vtb_map dv/units/map/gen_map_vectors.py dv/tests/cases/loaded_consts.hex
	$(PYTHON) dv/units/map/gen_map_vectors.py --out $(BUILD)/map --seed $(SEED)
	$(BUILD)/map/obj/Vtb_map $(SIM_ARGS) +vectors=$(BUILD)/map
