# Gate-level runs in Poppy from unknown state, with the kit's cell models without timing: the
# stitched four-context netlists that layout takes in, and the flat netlist of the default build.
POPPY ?= poppy
GL_THREADS ?= 2
GL_CELLS = $(filter-out %/dff.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
GL_NETLISTS = $(PNR_DIR)/hbv_top/synth/hbv_top.v $(PNR_DIR)/hbv_fmul/synth/hbv_fmul.v
GL_DEFAULT_NETLIST = $(BUILD)/syn/top/hbv_top.v
gl_sim = $(POPPY) sim -nospecify --timescale 1ns/10ps --seed 1 --threads $(GL_THREADS) \
	--build-threads $(GL_THREADS) -Irtl/pkg rtl/pkg/hbv_pkg.sv \
	rtl/common/sim/fakeregfile_128x64.sv $(GL_CELLS) $(1)

.PHONY: gl-reset gl-hash gl-reset-default gl-hash-default

# FOUR-CONTEXT NETLISTS
# The stitched netlists of eqv.mk exist only when every unit job of make eqv has proved its unit.

# Every control output known in reset and after it
gl-reset: $(GL_NETLISTS)
	@command -v $(POPPY) >/dev/null || { echo "gl-reset: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(call gl_sim,$(GL_NETLISTS)) dv/gl/hbv_gl_reset.sv --top hbv_gl_reset \
	  > $(BUILD)/gl/reset.log 2>&1; status=$$?; tail -5 $(BUILD)/gl/reset.log; exit $$status

# One HASH_G2 job against the model's result
gl-hash: $(GL_NETLISTS)
	@command -v $(POPPY) >/dev/null || { echo "gl-hash: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(call gl_sim,$(GL_NETLISTS)) -Idv/tb $(TB_FILES) --top hbv_tb_top +test=hash +hash_one \
	  +contexts=4 > $(BUILD)/gl/hash.log 2>&1; status=$$?; tail -5 $(BUILD)/gl/hash.log; exit $$status

# DEFAULT BUILD
# The netlist comes from make synth. A report that fails there still leaves the netlist, which
# these runs then take as it stands, because they simulate without delays.
$(GL_DEFAULT_NETLIST): $(RTL_FILES) rtl/hbv_default.f $(SYNTH_TOP_SDC)
	$(MAKE) --no-print-directory synth

gl-reset-default: $(GL_DEFAULT_NETLIST)
	@command -v $(POPPY) >/dev/null || { echo "gl-reset-default: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(call gl_sim,$(GL_DEFAULT_NETLIST)) dv/gl/hbv_gl_reset.sv --top hbv_gl_reset \
	  > $(BUILD)/gl/reset_default.log 2>&1; status=$$?; tail -5 $(BUILD)/gl/reset_default.log; \
	  exit $$status

gl-hash-default: $(GL_DEFAULT_NETLIST)
	@command -v $(POPPY) >/dev/null || { echo "gl-hash-default: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(call gl_sim,$(GL_DEFAULT_NETLIST)) -Idv/tb $(TB_FILES) --top hbv_tb_top +test=hash \
	  +hash_one > $(BUILD)/gl/hash_default.log 2>&1; status=$$?; \
	  tail -5 $(BUILD)/gl/hash_default.log; exit $$status
