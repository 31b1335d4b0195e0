UNIT_TESTS += test-parse test-parse-flush-race test-parse-macros

PARSE_BUILD = $(BUILD)/parse
PARSE_SIM = $(PARSE_BUILD)/obj/tb_parse

$(PARSE_SIM): dv/units/parse/tb_parse.sv $(RTL_FILES)
	@mkdir -p $(PARSE_BUILD)
	$(VERILATE) --top-module tb_parse -Mdir $(PARSE_BUILD)/obj -o tb_parse \
		rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/parse/parse.f dv/units/parse/tb_parse.sv

test-parse: $(PARSE_SIM)
	$(PYTHON) dv/units/parse/parse_vectors.py --seed $(SEED) --out $(PARSE_BUILD)
	$(PARSE_SIM) $(SIM_ARGS) +vectors=$(PARSE_BUILD)

# Flushes that meet an engine's report, which must then never be sent.
test-parse-flush-race: $(PARSE_SIM)
	$(PYTHON) dv/units/parse/parse_vectors.py --seed $(SEED) --out $(PARSE_BUILD)/race
	$(PARSE_SIM) $(SIM_ARGS) +vectors=$(PARSE_BUILD)/race +flush_race

# The same vectors with the arrays in the register-file macros
PARSE_MACRO_SIM = $(PARSE_BUILD)/macros/tb_parse

$(PARSE_MACRO_SIM): dv/units/parse/tb_parse.sv $(RTL_FILES)
	@mkdir -p $(PARSE_BUILD)
	$(VERILATE) --top-module tb_parse -Mdir $(PARSE_BUILD)/macros -o tb_parse +define+HBV_RAM_MACROS \
		-f rtl/common/sim/macros.f rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/parse/parse.f \
		dv/units/parse/tb_parse.sv > $(PARSE_BUILD)/macros.log

test-parse-macros: $(PARSE_MACRO_SIM)
	$(PYTHON) dv/units/parse/parse_vectors.py --seed $(SEED) --out $(PARSE_BUILD)/macros
	$(PARSE_MACRO_SIM) $(SIM_ARGS) +vectors=$(PARSE_BUILD)/macros

.PHONY: test-parse-flush-race
