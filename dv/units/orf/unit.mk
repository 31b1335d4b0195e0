UNIT_TESTS += test-orf

ORF_BUILD = $(BUILD)/orf
ORF_RTL = rtl/pkg/hbv_pkg.sv rtl/common/hbv_ram_1r1w.sv $(shell grep -v '^//' rtl/orf/orf.f)
ORF_TB = dv/units/orf/tb_orf_ram.sv dv/units/orf/tb_orf.sv
ORF_MACROS = +define+HBV_RAM_MACROS $(shell grep -v '^//' rtl/common/sim/macros.f)

# Each variant is one configuration, with the arrays in flops or in macros.
ORF_VARIANTS = default layout_macros no_pairing
ORF_ARGS_layout_macros = $(ORF_MACROS) +define+TB_CFG=HBV_CFG_LAYOUT
ORF_ARGS_no_pairing = +define+TB_CFG=HBV_CFG_NO_PAIRING

$(ORF_BUILD)/%/tb: $(ORF_RTL) $(ORF_TB) rtl/common/sim/fakeregfile_128x64.sv
	@mkdir -p $(ORF_BUILD)/$*
	$(VERILATE) --top-module tb_orf -Mdir $(ORF_BUILD)/$* -o tb $(ORF_ARGS_$*) $(ORF_RTL) $(ORF_TB) \
		> $(ORF_BUILD)/$*.log

test-orf:
	@mkdir -p $(ORF_BUILD)
	$(PYTHON) rtl/orf/gen_const_rom.py --out $(ORF_BUILD)/hbv_const_rom.sv --memh $(ORF_BUILD)/const.memh
	cmp $(ORF_BUILD)/hbv_const_rom.sv rtl/orf/hbv_const_rom.sv
	$(PYTHON) dv/units/orf/check_const_rom.py $(ORF_BUILD)/const.memh
	$(MAKE) --no-print-directory -j $(words $(ORF_VARIANTS)) $(foreach v,$(ORF_VARIANTS),$(ORF_BUILD)/$(v)/tb)
	@set -e; for variant in $(ORF_VARIANTS); do \
		echo "operand store, $$variant"; \
		rm -f $(ORF_BUILD)/$$variant.trace.*; \
		$(ORF_BUILD)/$$variant/tb $(SIM_ARGS) +const_memh=$(ORF_BUILD)/const.memh \
			+ram_trace=$(ORF_BUILD)/$$variant.trace; \
		cat $(ORF_BUILD)/$$variant.trace.* | sort > $(ORF_BUILD)/$$variant.reads; \
	done
	cmp $(ORF_BUILD)/default.reads $(ORF_BUILD)/layout_macros.reads
