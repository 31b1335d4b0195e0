UNIT_TESTS += test-xmd test-xmd-macros

XMD_BUILD = $(BUILD)/xmd
XMD_SIM = $(XMD_BUILD)/obj/tb_xmd

# Both builds take a little longer at -O1 than at -O0, and their runs take a fifth of the time.
$(XMD_SIM): SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(XMD_SIM): dv/units/xmd/tb_xmd.sv $(RTL_FILES)
	@mkdir -p $(XMD_BUILD)
	$(VERILATE) --top-module tb_xmd -Mdir $(XMD_BUILD)/obj -o tb_xmd \
		rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/xmd/xmd.f dv/units/xmd/tb_xmd.sv

test-xmd: $(XMD_SIM)
	$(PYTHON) dv/units/xmd/xmd_vectors.py --seed $(SEED) --out $(XMD_BUILD)
	$(XMD_SIM) $(SIM_ARGS) +vectors=$(XMD_BUILD)

# The same vectors with the arrays in the register-file macros
XMD_MACRO_SIM = $(XMD_BUILD)/macros/tb_xmd

$(XMD_MACRO_SIM): SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(XMD_MACRO_SIM): dv/units/xmd/tb_xmd.sv $(RTL_FILES)
	@mkdir -p $(XMD_BUILD)
	$(VERILATE) --top-module tb_xmd -Mdir $(XMD_BUILD)/macros -o tb_xmd +define+HBV_RAM_MACROS \
		-f rtl/common/sim/macros.f rtl/pkg/hbv_pkg.sv -f rtl/common/common.f -f rtl/xmd/xmd.f \
		dv/units/xmd/tb_xmd.sv > $(XMD_BUILD)/macros.log

test-xmd-macros: $(XMD_MACRO_SIM)
	$(PYTHON) dv/units/xmd/xmd_vectors.py --seed $(SEED) --out $(XMD_BUILD)/macros
	$(XMD_MACRO_SIM) $(SIM_ARGS) +vectors=$(XMD_BUILD)/macros
