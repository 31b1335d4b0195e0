UNIT_TESTS += test-pages

PAGES_BUILD = $(BUILD)/pages
PAGES_RTL = rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv
PAGES_TB = dv/units/pages/tb_pair_pages.sv
# 16 contexts, and the layout build's 4
PAGES_VARIANTS = default layout
PAGES_ARGS_layout = +define+TB_CFG=HBV_CFG_LAYOUT
PAGES_SEEDS = 1 2 3

$(PAGES_BUILD)/%/tb: $(PAGES_RTL) $(PAGES_TB)
	@mkdir -p $(@D)
	$(VERILATE) --top-module tb_pair_pages -Mdir $(@D) -o tb $(PAGES_ARGS_$*) $(PAGES_RTL) $(PAGES_TB) \
		> $(PAGES_BUILD)/$*.log

.PHONY: test-pages
test-pages: $(foreach v,$(PAGES_VARIANTS),$(PAGES_BUILD)/$(v)/tb)
	@set -e; for variant in $(PAGES_VARIANTS); do \
		for seed in $(PAGES_SEEDS); do \
			echo "page allocator, $$variant, seed $$seed"; \
			$(PAGES_BUILD)/$$variant/tb $(SIM_ARGS) +seed=$$seed; \
		done; \
	done
