UNIT_TESTS += test-ram-collision

RAM_BUILD = $(BUILD)/ram
RAM_MACROS = +define+HBV_RAM_MACROS $(shell grep -v '^//' rtl/common/sim/macros.f)
RAM_ARGS_macros = $(RAM_MACROS)

$(RAM_BUILD)/%/tb: rtl/pkg/hbv_pkg.sv rtl/common/hbv_ram_1r1w.sv rtl/common/sim/fakeregfile_128x64.sv \
		dv/units/ram/tb_ram_collision.sv
	@mkdir -p $(RAM_BUILD)
	$(VERILATE) --top-module tb_ram_collision -Mdir $(RAM_BUILD)/$* -o tb $(RAM_ARGS_$*) \
		rtl/pkg/hbv_pkg.sv rtl/common/hbv_ram_1r1w.sv dv/units/ram/tb_ram_collision.sv \
		> $(RAM_BUILD)/$*.log

test-ram-collision: $(RAM_BUILD)/flops/tb $(RAM_BUILD)/macros/tb
	@set -e; for mode in flops macros; do \
		echo "RAM wrapper, $$mode"; \
		$(RAM_BUILD)/$$mode/tb $(SIM_ARGS) +collide=none > $(RAM_BUILD)/$$mode.none.log 2>&1 \
			|| { echo "FAIL: traffic without a collision ($(RAM_BUILD)/$$mode.none.log)"; exit 1; }; \
		for which in small large; do \
			bash dv/units/ram/expect_assertion.sh $(RAM_BUILD)/$$mode.$$which.log \
				tb_ram_collision.u_$$which.g_no_collision.a_no_collision \
				$(RAM_BUILD)/$$mode/tb $(SIM_ARGS) +collide=$$which; \
		done; \
	done
