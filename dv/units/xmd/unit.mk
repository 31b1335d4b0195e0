UNIT_TESTS += test-xmd

XMD_BUILD = $(BUILD)/xmd

test-xmd:
	@mkdir -p $(XMD_BUILD)
	$(PYTHON) dv/units/xmd/xmd_vectors.py --seed $(SEED) --out $(XMD_BUILD)
	$(VERILATE) --top-module tb_xmd -Mdir $(XMD_BUILD)/obj -o tb_xmd \
		rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/xmd/xmd.f dv/units/xmd/tb_xmd.sv
	$(XMD_BUILD)/obj/tb_xmd $(SIM_ARGS) +vectors=$(XMD_BUILD)
