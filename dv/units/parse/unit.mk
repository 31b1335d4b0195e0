UNIT_TESTS += test-parse

PARSE_BUILD = $(BUILD)/parse

test-parse:
	@mkdir -p $(PARSE_BUILD)
	$(PYTHON) dv/units/parse/parse_vectors.py --seed $(SEED) --out $(PARSE_BUILD)
	$(VERILATE) --top-module tb_parse -Mdir $(PARSE_BUILD)/obj -o tb_parse \
		rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/parse/parse.f dv/units/parse/tb_parse.sv
	$(PARSE_BUILD)/obj/tb_parse $(SIM_ARGS) +vectors=$(PARSE_BUILD)
