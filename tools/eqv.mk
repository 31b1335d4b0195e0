# Equivalence of the layout builds by eqcheck, one job per unit. Each unit is synthesized as
# layout takes it, with the units below it as black boxes, and proved against the reference that
# gatesyn writes of the same text with the same boxes. Layout takes the proved netlists, joined.
EQCHECK ?= eqcheck
EQV_DIR = $(abspath $(BUILD)/eqv)
EQV_THREADS ?= 2
EQV_MEMORY_GB ?= 7
EQV_WALL_S ?= 3600
EQV_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

# FIELD UNIT
# The multiply lane is taken apart once more, as its three Karatsuba products hold most of its
# cells. The product is proved alone with both inputs free, which covers the two instances
# whose second input is a constant.
FMUL_LANES = hbv_fmul_mul hbv_fmul_lin hbv_fmul_leg
EQV_TOP_fmul_lin = hbv_fmul_lin
EQV_TOP_fmul_leg = hbv_fmul_leg
EQV_TOP_fmul_kara = hbv_fmul_kara
EQV_TOP_fmul_mul = hbv_fmul_mul
EQV_BOXES_fmul_mul = hbv_fmul_kara
EQV_TOP_fmul = hbv_fmul
EQV_BOXES_fmul = $(FMUL_LANES)
EQV_ELAB_fmul = yes

# TOP AT FOUR CONTEXTS
# One job for each unit alone, with the parameters that the top gives it, and one for the glue
# with every unit and hbv_fmul boxed. A unit job takes its parameters and the name of its box from
# the glue's reference, and its netlist is written under that name, so that layout can take the
# proved netlists as they are.
TOP_UNITS = csr dma jobs parse xmd map g2 g1 pair sched orf drbg rst_sync
TOP_BOXES = hbv_fmul $(addprefix hbv_,$(TOP_UNITS))
define top_unit
EQV_TOP_top_$(1) = hbv_$(1)
EQV_PARENT_top_$(1) = top_glue
endef
$(foreach unit,$(TOP_UNITS),$(eval $(call top_unit,$(unit))))
EQV_TOP_top_glue = hbv_top
EQV_BOXES_top_glue = $(TOP_BOXES)

# The reset synchronizer is boxed in the glue, because eqcheck finds no partner under free
# registers for a register that drives clears, and the control rule then fails. The glue's clears
# are checked from the box's pin, so the synchronizer's job must show that the pin comes from a
# register. The rule does not look at an output by itself, and a copy whose output came through
# a NOR of both stages passed it.
EQV_REGISTERED_top_rst_sync = @outputs

# Budgets of the small jobs
EQV_WALL_S_top_glue = 600
EQV_WALL_S_top_rst_sync = 600

EQV_FMUL_UNITS = fmul_lin fmul_leg fmul_kara fmul_mul fmul
EQV_TOP_UNITS = $(addprefix top_,$(TOP_UNITS) glue)
EQV_UNITS = $(EQV_FMUL_UNITS) $(EQV_TOP_UNITS)

.PHONY: eqv eqv-fmul eqv-top
eqv: $(EQV_UNITS:%=$(EQV_DIR)/%/status)
	@$(PYTHON) tools/eqv_report.py $(EQV_UNITS:%=$(EQV_DIR)/%)
eqv-fmul: $(EQV_FMUL_UNITS:%=$(EQV_DIR)/%/status)
	@$(PYTHON) tools/eqv_report.py $(EQV_FMUL_UNITS:%=$(EQV_DIR)/%)
eqv-top: $(EQV_TOP_UNITS:%=$(EQV_DIR)/%/status)
	@$(PYTHON) tools/eqv_report.py $(EQV_TOP_UNITS:%=$(EQV_DIR)/%)

# Boxes with parameters are written by name and parameter set, alike in netlist and reference.
EQV_BOX_ARGS = $(if $(EQV_BOXES_$*),--boxes-by-parameters $(addprefix --blackbox ,$(EQV_BOXES_$*)))

# A netlist can't pass a type parameter on to a black box, and the lanes take their request and
# result types so. Their parent is therefore read from the elaborated text with the hierarchy
# kept, where every port is a plain vector.
EQV_SOURCES = $(if $(EQV_ELAB_$*),$(EQV_DIR)/$*/elab.sv,-f rtl/hbv_layout.f)

# A job under a parent is built with the parameters of its box there and proved under the box's
# name (box.txt: the name, then the -G words).
EQV_NAME = $(if $(EQV_PARENT_$*),$$(head -1 $(EQV_DIR)/$*/box.txt),$(EQV_TOP_$*))
EQV_PARAMETERS = $(if $(EQV_PARENT_$*),$$(tail -n +2 $(EQV_DIR)/$*/box.txt))

# SYNTHESIS
# A unit is built again when its top or boxes change. The list is replaced only when its text
# changes, as the job file is.
$(EQV_DIR)/%/boxes.txt: tools/eqv.mk
	@mkdir -p $(@D)
	@echo $(EQV_TOP_$*) $(EQV_BOXES_$*) > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# The synthesis for layout: its constraints (the layout's, with the margin held back) and options,
# with the stages that guide the search
.SECONDEXPANSION:
$(EQV_DIR)/%/in/net.v: $(RTL_FILES) rtl/hbv_layout.f $(PNR_SDC) $(PNR_SYNTH_SDC) $(EQV_DIR)/%/boxes.txt \
	  $$(if $$(EQV_PARENT_$$*),$(EQV_DIR)/$$(EQV_PARENT_$$*)/in/ref.v)
	@command -v $(GATESYN) >/dev/null || { echo "eqv: synthesis tool not found" >&2; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	$(if $(EQV_PARENT_$*),$(PYTHON) tools/stitch.py box $(EQV_DIR)/$(EQV_PARENT_$*)/in/ref.v.boxes \
	  $(EQV_TOP_$*) > $(EQV_DIR)/$*/box.txt)
	$(if $(EQV_ELAB_$*),$(GATESYN) elab --top $(EQV_TOP_$*) --keep-hier -D HBV_RAM_MACROS \
	  -o $(EQV_DIR)/$*/elab.sv -f rtl/hbv_layout.f > $(EQV_DIR)/$*/elab.log 2>&1)
	$(GATESYN) --top $(EQV_TOP_$*) $(EQV_PARAMETERS) $(EQV_BOX_ARGS) $(addprefix --lib ,$(EQV_LIBS)) \
	  -D HBV_RAM_MACROS $(addprefix --dont-use ,$(ASAP7_DONT_USE)) --sdc $(PNR_SYNTH_SDC) --sdc-dir syn/pnr \
	  --reset rst_ni --same-polarity --threads $(EQV_THREADS) --stages $(@D)/stages \
	  --stat $(EQV_DIR)/$*/synth.stat -o $@ $(EQV_SOURCES) > $(EQV_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(EQV_DIR)/$*/synth.log; exit 1; }
	$(if $(EQV_PARENT_$*),sed -i "s/^module $(EQV_TOP_$*)$(open)/module $(EQV_NAME)$(open)/" $@ \
	  && grep -q "^module $(EQV_NAME)$(open)" $@)

# REFERENCE
$(EQV_DIR)/%/in/ref.v: $(EQV_DIR)/%/in/net.v
	$(GATESYN) ref --top $(EQV_TOP_$*) $(EQV_PARAMETERS) $(EQV_BOX_ARGS) --lib $(ASAP7_MACRO_LIBS) \
	  -D HBV_RAM_MACROS --findings $(EQV_DIR)/$*/ref.findings -o $@ $(EQV_SOURCES) \
	  > $(EQV_DIR)/$*/ref.log 2>&1 || { tail -20 $(EQV_DIR)/$*/ref.log; exit 1; }

# JOB
# Registers are free, so that merged and inverted ones pass, and the netlist has to agree with
# the text from its own power-up on (mode replace). eqcheck refuses inputs in its working folder
# and paths through links, so the job runs in the unit's real folder with its inputs in in/.
# A job file is replaced only when its text changes, so that an edit of this file does not run
# every job again.
$(EQV_DIR)/%/job.yaml: $(EQV_DIR)/%/in/ref.v tools/eqv.mk
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQV_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(EQV_NAME)'"; \
	  echo "liberty_files: [$(subst $() ,$(comma) ,$(EQV_LIBS:%='%'))]"; \
	  echo "mode: replace"; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(@D)/ref.findings; \
	  then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  $(if $(EQV_REGISTERED_$*),echo "keep_registered: [$(subst $() ,$(comma) ,$(EQV_REGISTERED_$*:%='%'))]";) \
	  $(if $(EQV_RESET_$*),echo "reset: {$(EQV_RESET_$*): 0}"; echo "reset_cycles: 3";) \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQV_THREADS)"; \
	  echo "budget_wall_s: $(EQV_BUDGET)"; \
	  echo "budget_rss_gb: $(EQV_MEMORY_GB)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@
comma := ,
open := (
EQV_BUDGET = $(or $(EQV_WALL_S_$*),$(EQV_WALL_S))

# CHECK
# Every job writes its exit code, time and peak memory; only exit 0 is a proof. The status also
# holds a hash of the job file, netlist and reference, which the stitch checks against the
# netlist it joins. A proof is taken over without a new run only where these inputs are the
# same as in the last proof, because synthesis gives the same netlist from the same text and a
# change anywhere in the RTL builds every unit again. A job still running 300 s past its budget
# is stopped, and its exit 124 fails.
EQV_INPUTS = job.yaml in/net.v in/ref.v in/ref.v.boxes
$(EQV_DIR)/%/status: $(EQV_DIR)/%/job.yaml $(EQV_DIR)/%/in/net.v $(EQV_DIR)/%/in/ref.v
	@command -v $(EQCHECK) >/dev/null || { echo "exit 5 tool not found" > $@; exit 0; }
	@cd $(@D) && inputs=$$(cat $(EQV_INPUTS) | sha256sum | cut -c1-64); \
	  if [ -f status ] && head -1 status | grep -q '^exit 0 ' && sed -n 2p status | grep -qx "inputs $$inputs"; \
	  then head -2 status > status.new && mv status.new status; \
	    echo "eqv: $* (the inputs of its last proof)"; \
	  else echo "eqv: $* ($(EQV_TOP_$*)$(if $(EQV_BOXES_$*), without $(EQV_BOXES_$*)))"; \
	    rm -rf status report.json eqcheck.log eqcheck.work.*; \
	    /usr/bin/time -f '%e %M' -o time.txt timeout $$(($(EQV_BUDGET) + 300)) \
	      $(EQCHECK) --config job.yaml > run.log 2>&1; \
	    echo "exit $$? $$(cat time.txt | tail -1)" > status; echo "inputs $$inputs" >> status; \
	    tail -1 run.log; fi

# NETLISTS FOR LAYOUT
# The unit netlists that the jobs of make eqv proved, joined by stitch.py, which fails unless
# every box is filled by exactly one proved netlist of its name, parameters and ports. A netlist
# is replaced only when its text changes, so that a new proof of the same netlist does not start
# layout again.
FMUL_JOBS = fmul fmul_mul fmul_kara fmul_lin fmul_leg
TOP_JOBS = top_glue $(addprefix top_,$(TOP_UNITS))
STITCH = $(PYTHON) tools/stitch.py join $(addprefix --lib ,$(EQV_LIBS))

$(PNR_DIR)/hbv_fmul/synth/hbv_fmul.v: $(FMUL_JOBS:%=$(EQV_DIR)/%/status) tools/stitch.py
	@mkdir -p $(@D)
	$(STITCH) -o $@.new $(FMUL_JOBS:%=$(EQV_DIR)/%) > $(@D)/stitch.log 2>&1 \
	  || { cat $(@D)/stitch.log; rm -f $@.new; exit 1; }
	@tail -1 $(@D)/stitch.log
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# The top leaves hbv_fmul a box, which layout fills with the macro of its own run under its plain
# name. That macro was proved with its default parameters, so the stitch first checks that the
# top's parameters give hbv_fmul the same elaborated text.
$(PNR_DIR)/hbv_top/synth/hbv_top.v: $(TOP_JOBS:%=$(EQV_DIR)/%/status) $(EQV_DIR)/fmul/status tools/stitch.py
	@mkdir -p $(@D)
	$(PYTHON) tools/stitch.py box $(EQV_DIR)/top_glue/in/ref.v.boxes hbv_fmul > $(@D)/hbv_fmul.box
	$(GATESYN) elab --top hbv_fmul --keep-hier -D HBV_RAM_MACROS $$(tail -n +2 $(@D)/hbv_fmul.box) \
	  -o $(@D)/hbv_fmul.elab.sv -f rtl/hbv_layout.f > $(@D)/hbv_fmul.elab.log 2>&1
	cmp $(@D)/hbv_fmul.elab.sv $(EQV_DIR)/fmul/elab.sv
	$(STITCH) --macro hbv_fmul=$(EQV_DIR)/fmul/in/net.v -o $@.new $(TOP_JOBS:%=$(EQV_DIR)/%) \
	  > $(@D)/stitch.log 2>&1 || { cat $(@D)/stitch.log; rm -f $@.new; exit 1; }
	@tail -1 $(@D)/stitch.log
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# ROUTED NETLISTS
# Golden is the netlist that layout took in, which must be the stitched netlist of the unit jobs
# above, byte for byte, so that the unit proofs and this one make one chain. Registers keep their
# names through layout, so they are paired. The top reads hbv_fmul by the model of its abstract,
# and so compares it at its pins. The routed netlist holds no fill, tap or decap cells. eqcheck
# would drop them and pass, so the report fails a pass that dropped any cell. Registers left
# unpaired are named by the report with their reason (unpaired.txt). A job whose inputs are
# missing writes exit 6 and its reason, and is listed.
EQV_LAYOUT_DIR ?= $(PNR_DIR)
EQV_FMUL_MODEL ?= $(EQV_LAYOUT_DIR)/hbv_fmul/results/asap7/hbv_fmul/base/hbv_fmul_WC.lib
EQV_TOP_routed_fmul = hbv_fmul
EQV_TOP_routed_top = hbv_top
EQV_ROUTED_UNITS = routed_fmul routed_top

# The routed job runs after the unit jobs whatever their verdicts, so that a failed stitch or job
# still leaves the whole chain listed.
.PHONY: eqv-routed eqv-routed-fmul eqv-routed-top eqv-always
eqv-routed: $(EQV_UNITS:%=$(EQV_DIR)/%/status)
	@rm -rf $(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%)
	-@$(MAKE) --no-print-directory -k $(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%/status)
	@$(PYTHON) tools/eqv_report.py $(EQV_UNITS:%=$(EQV_DIR)/%) $(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%)
eqv-routed-fmul: $(EQV_FMUL_UNITS:%=$(EQV_DIR)/%/status)
	@rm -rf $(EQV_DIR)/routed_fmul
	-@$(MAKE) --no-print-directory $(EQV_DIR)/routed_fmul/status
	@$(PYTHON) tools/eqv_report.py $(EQV_FMUL_UNITS:%=$(EQV_DIR)/%) $(EQV_DIR)/routed_fmul
eqv-routed-top: $(EQV_TOP_UNITS:%=$(EQV_DIR)/%/status)
	@rm -rf $(EQV_DIR)/routed_top
	-@$(MAKE) --no-print-directory $(EQV_DIR)/routed_top/status
	@$(PYTHON) tools/eqv_report.py $(EQV_TOP_UNITS:%=$(EQV_DIR)/%) $(EQV_DIR)/routed_top

$(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%/job.yaml): $(EQV_DIR)/%/job.yaml: tools/eqv.mk eqv-always \
	  $(PNR_DIR)/$$(EQV_TOP_$$*)/synth/$$(EQV_TOP_$$*).v
	@rm -rf $(@D) && mkdir -p $(@D)/in
	@design=$(EQV_TOP_$*); base=$(EQV_LAYOUT_DIR)/$$design/results/asap7/$$design/base; \
	  if [ ! -f $$base/6_final.v ]; then echo "no routed netlist $$base/6_final.v" > $(@D)/reason; \
	  elif ! cmp -s $$base/1_2_yosys.v $(PNR_DIR)/$$design/synth/$$design.v; then \
	    echo "layout took in $$base/1_2_yosys.v, not the stitched netlist" > $(@D)/reason; \
	  elif [ $$design = hbv_top ] && [ ! -f $(EQV_FMUL_MODEL) ]; then \
	    echo "no model of hbv_fmul $(EQV_FMUL_MODEL)" > $(@D)/reason; \
	  else cp $$base/1_2_yosys.v $(@D)/in/golden.v && cp $$base/6_final.v $(@D)/in/net.v; fi
	@{ echo "input_paths: ['in/golden.v', 'in/net.v']"; \
	  echo "verilog_design1_top: '$(EQV_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(EQV_TOP_$*)'"; \
	  echo "liberty_files: [$(subst $() ,$(comma) ,$(patsubst %,'%',$(EQV_LIBS) \
	    $(if $(filter hbv_top,$(EQV_TOP_$*)),$(EQV_FMUL_MODEL))))]"; \
	  echo "registers: paired"; \
	  echo "clock: ['clk_i']"; \
	  echo "threads: $(EQV_THREADS)"; \
	  echo "budget_wall_s: $(EQV_BUDGET)"; \
	  echo "budget_rss_gb: $(EQV_MEMORY_GB)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $@

# As in the unit jobs, a job still running 300 s past its budget is stopped and fails with exit 124.
$(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%/status): $(EQV_DIR)/%/status: $(EQV_DIR)/%/job.yaml
	@command -v $(EQCHECK) >/dev/null || { echo "exit 5 tool not found" > $@; exit 0; }
	@if [ -f $(@D)/reason ]; then echo "exit 6" > $@; echo "eqv: $*: $$(cat $(@D)/reason)"; \
	else echo "eqv: $* ($(EQV_TOP_$*), routed against the stitched netlist)"; \
	  cd $(@D) && /usr/bin/time -f '%e %M' -o time.txt timeout $$(($(EQV_BUDGET) + 300)) \
	    $(EQCHECK) --config job.yaml > run.log 2>&1; \
	  echo "exit $$? $$(cat time.txt | tail -1)" > status; tail -1 run.log; fi

.SECONDARY: $(foreach unit,$(EQV_UNITS),$(addprefix $(EQV_DIR)/$(unit)/,boxes.txt in/net.v in/ref.v job.yaml)) \
	$(EQV_ROUTED_UNITS:%=$(EQV_DIR)/%/job.yaml)
