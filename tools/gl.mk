# Gate-level runs in Poppy from unknown state, with the kit's cell models without timing: the
# stitched four-context netlists that layout takes in, and the flat netlist of the default build.
POPPY ?= poppy
GL_THREADS ?= 2
GL_CELLS = $(filter-out %/dff.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
GL_NETLISTS = $(PNR_DIR)/hbv_top/synth/hbv_top.v $(PNR_DIR)/hbv_fmul/synth/hbv_fmul.v
GL_DEFAULT_NETLIST = $(BUILD)/syn/top/hbv_top.v
GL_RESET = dv/gl/hbv_gl_reset.sv --top hbv_gl_reset
GL_TB = -Idv/tb $(TB_FILES) --top hbv_tb_top

# Poppy exits 1 on $error, $fatal or a failed assertion. The log must also hold the closing line
# of its test (the reset check's, or the testbench's count with no failed check).
GL_RESET_PASS = ^every control output known
GL_TB_PASS = ^[0-9]+ passed, 0 failed$$

# $(call gl_run,target,netlists,test and plusargs,log name,closing line)
define gl_run
	@command -v $(POPPY) >/dev/null || { echo "$(1): simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	@log=$(BUILD)/gl/$(4).log; \
	$(POPPY) sim -nospecify --timescale 1ns/10ps --seed 1 --threads $(GL_THREADS) \
	  --build-threads $(GL_THREADS) -Irtl/pkg rtl/pkg/hbv_pkg.sv \
	  rtl/common/sim/fakeregfile_128x64.sv $(GL_CELLS) $(2) $(3) > $$log 2>&1; \
	status=$$?; tail -5 $$log; \
	if ! grep -q -E '$(5)' $$log; then \
	  echo "$(1): no closing line of the test in $$log" >&2; status=1; \
	fi; \
	exit $$status
endef

.PHONY: gl-reset gl-hash gl-hash-g1 gl-reset-default gl-hash-default gl-hash-g1-default

# FOUR-CONTEXT NETLISTS
# The stitched netlists of eqv.mk exist only when every unit job of make eqv has proved its unit.

# Every control output known in reset and after it
gl-reset: $(GL_NETLISTS)
	$(call gl_run,$@,$(GL_NETLISTS),$(GL_RESET),reset,$(GL_RESET_PASS))

# One HASH_G2 job against the model's result
gl-hash: $(GL_NETLISTS)
	$(call gl_run,$@,$(GL_NETLISTS),$(GL_TB) +test=hash +hash_one +contexts=4,hash,$(GL_TB_PASS))

# One HASH_G1 job of 32 bytes against the model's result
gl-hash-g1: $(GL_NETLISTS)
	$(call gl_run,$@,$(GL_NETLISTS),$(GL_TB) +test=hash_g1 +hash_one +contexts=4,hash_g1,$(GL_TB_PASS))

# DEFAULT BUILD
# The netlist comes from make synth. A report that fails there still leaves the netlist, which
# these runs then take as it stands, because they simulate without delays.
$(GL_DEFAULT_NETLIST): $(RTL_FILES) rtl/hbv_default.f $(SYNTH_TOP_SDC)
	$(MAKE) --no-print-directory synth

gl-reset-default: $(GL_DEFAULT_NETLIST)
	$(call gl_run,$@,$(GL_DEFAULT_NETLIST),$(GL_RESET),reset_default,$(GL_RESET_PASS))

gl-hash-default: $(GL_DEFAULT_NETLIST)
	$(call gl_run,$@,$(GL_DEFAULT_NETLIST),$(GL_TB) +test=hash +hash_one,hash_default,$(GL_TB_PASS))

gl-hash-g1-default: $(GL_DEFAULT_NETLIST)
	$(call gl_run,$@,$(GL_DEFAULT_NETLIST),$(GL_TB) +test=hash_g1 +hash_one,hash_g1_default,$(GL_TB_PASS))
