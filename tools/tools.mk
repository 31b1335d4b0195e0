# Commands of the team's synthesis tool: the elaboration check and unit synthesis.
GATESYN ?= gatesyn
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# ELABORATION
# Every build is read whole; latches, loops, undriven and multiply driven nets are refused.
elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: synthesis tool not found" >&2; exit 1; }
	@set -e; for build in $(BUILDS); do \
	  echo "elab: $$build ($(ELAB_TOPS))"; \
	  $(GATESYN) lint $(addprefix --top ,$(ELAB_TOPS)) --rules chip --no-latches -f rtl/hbv_$$build.f; \
	done

# UNIT SYNTHESIS AT THE SLOW CORNER
# Built with the margin of syn/hbv_margin.sdc held back, so that the slack reported against the
# full period is real; the report fails without a timing summary or when the full period is missed.
# Arrays over 4,096 bits go to register-file macros, as in the whole chip.
SYNTH_UNIT_SDC = syn/hbv_margin.sdc
synth-%:
	@command -v $(GATESYN) >/dev/null || { echo "synth: synthesis tool not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/syn
	$(GATESYN) --top hbv_$* $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) -D HBV_RAM_MACROS \
	  $(addprefix --dont-use ,$(ASAP7_DONT_USE)) $(addprefix --sdc ,$(SYNTH_UNIT_SDC)) \
	  --reset rst_ni --same-polarity --threads $(JOBS) \
	  --stat $(BUILD)/syn/hbv_$*.stat -o $(BUILD)/syn/hbv_$*.v -f rtl/hbv_default.f \
	  > $(BUILD)/syn/hbv_$*.log 2>&1
	$(PYTHON) tools/synth_report.py $(BUILD)/syn/hbv_$*.log --unit-margin-from syn/hbv_margin.sdc \
	  > $(BUILD)/syn/hbv_$*.rpt; status=$$?; cat $(BUILD)/syn/hbv_$*.rpt; exit $$status

# WHOLE-CHIP SYNTHESIS
# The default build, arrays over 4,096 bits in register-file macros, reset pins untimed, built with
# the same margin held back as a unit. The report fails on a missing section, an unread line or a
# missed clock.
ASAP7_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_TOP_SDC = syn/hbv_margin.sdc syn/hbv_top.sdc
synth:
	@command -v $(GATESYN) >/dev/null || { echo "synth: synthesis tool not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/syn/top
	$(GATESYN) tools/synth_top.tcl hbv_top rtl/hbv_default.f $(BUILD)/syn/top $(JOBS) \
	  "$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" "$(subst ',,$(ASAP7_DONT_USE))" "$(SYNTH_TOP_SDC)" \
	  > $(BUILD)/syn/top/hbv_top.log 2>&1
	$(PYTHON) tools/synth_report.py $(BUILD)/syn/top/hbv_top.log --margin-from syn/hbv_margin.sdc \
	  > $(BUILD)/syn/top/hbv_top.rpt; \
	  status=$$?; cat $(BUILD)/syn/top/hbv_top.rpt; exit $$status

.PHONY: synth
-include tools/layout.mk
-include tools/eqv.mk
-include tools/gl.mk
-include tools/sva.mk
-include tools/sim4.mk
