# Gate-level runs in Poppy: the four-context netlists of layout synthesis, the kit's cell models
# without timing, from unknown state.
POPPY ?= poppy
GL_CELLS = $(filter-out %/dff.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
GL_NETLISTS = $(PNR_DIR)/hbv_top/synth/hbv_top.v $(PNR_DIR)/hbv_fmul/synth/hbv_fmul.v
GL_SIM = $(POPPY) sim -nospecify --timescale 1ns/10ps --seed 1 --threads 2 --build-threads 2 \
	-Irtl/pkg rtl/pkg/hbv_pkg.sv \
	rtl/common/sim/fakeregfile_128x64.sv $(GL_CELLS) $(GL_NETLISTS)

.PHONY: gl-reset gl-hash

# Every control output known in reset and after it
gl-reset: $(GL_NETLISTS)
	@command -v $(POPPY) >/dev/null || { echo "gl-reset: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(GL_SIM) dv/gl/hbv_gl_reset.sv --top hbv_gl_reset > $(BUILD)/gl/reset.log 2>&1; \
	  status=$$?; tail -5 $(BUILD)/gl/reset.log; exit $$status

# One HASH_G2 job against the model's result
gl-hash: $(GL_NETLISTS)
	@command -v $(POPPY) >/dev/null || { echo "gl-hash: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/gl
	$(GL_SIM) -Idv/tb $(TB_FILES) --top hbv_tb_top +test=hash +hash_one +contexts=4 \
	  > $(BUILD)/gl/hash.log 2>&1; status=$$?; tail -5 $(BUILD)/gl/hash.log; exit $$status
