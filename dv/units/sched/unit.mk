SCHED_TB_DIR := dv/units/sched
SCHED_SOURCES = rtl/pkg/hbv_pkg.sv $(shell grep -v '^//' rtl/sched/sched.f) $(SCHED_TB_DIR)/tb_sched.sv
UNIT_TESTS += test-sched

# At -O1 a build takes a quarter longer than at -O0 and its runs a fifth of the time. In make test
# the two even out, and the mutant rows, whose builds come mostly from the compiler cache, gain.
$(BUILD)/sched/write_through/Vtb_sched $(BUILD)/sched/old_read/Vtb_sched: SIM_CXX_FLAGS = $(SIM_CXX_FAST)

# The default build matches the write-through operand store. The second build checks the
# scheduler timed for an operand store that returns the old word on a same-cycle write.
$(BUILD)/sched/write_through/Vtb_sched: $(SCHED_SOURCES)
	@mkdir -p $(@D)
	$(VERILATE) -Mdir $(@D) --top-module tb_sched -o Vtb_sched \
		rtl/pkg/hbv_pkg.sv -f rtl/sched/sched.f $(SCHED_TB_DIR)/tb_sched.sv

$(BUILD)/sched/old_read/Vtb_sched: $(SCHED_SOURCES)
	@mkdir -p $(@D)
	$(VERILATE) -Mdir $(@D) --top-module tb_sched -o Vtb_sched +define+SCHED_OLD_READ \
		rtl/pkg/hbv_pkg.sv -f rtl/sched/sched.f $(SCHED_TB_DIR)/tb_sched.sv

define sched_runs
	@for args in $(SCHED_RUNS); do \
		echo "$(1) $$args"; \
		$(1) $(SIM_ARGS) $$args || exit 1; \
	done
endef

# Each run of the default build is a target of its own, so the runs can go side by side.
# The frequent flushes land in the middle of Fp2 loads, whose second slot must not read the
# load-buffer slot that the flush has cleared. A quarter of the pair-store LOAD and STORE slots
# are met by a flush of their context, so that the rest of the operation must leave the pair
# store alone.
SCHED_RUN_NAMES = random flush flush-often turn chain-fp chain-fp2 hold hold-fp2
SCHED_ARGS_random = +mode=random +seed=$(SEED)
SCHED_ARGS_flush = +mode=random +flush=300 +seed=$$(( $(SEED) + 1 ))
SCHED_ARGS_flush-often = +mode=random +flush=20 +flush_pair=4 +seed=$$(( $(SEED) + 1 ))
SCHED_ARGS_turn = +mode=turn +seed=$(SEED)
SCHED_ARGS_chain-fp = +mode=chain +kind=fp +ops=300 +seed=$(SEED)
SCHED_ARGS_chain-fp2 = +mode=chain +kind=fp2 +ops=300 +seed=$(SEED)
SCHED_ARGS_hold = +mode=hold +ops=600 +seed=$(SEED)
SCHED_ARGS_hold-fp2 = +mode=hold +kind=fp2 +ops=600 +seed=$(SEED)
SCHED_RUNS = $(foreach run,$(SCHED_RUN_NAMES),"$(SCHED_ARGS_$(run))")

.PHONY: test-sched test-sched-old-read $(addprefix test-sched-run-,$(SCHED_RUN_NAMES))
test-sched: $(addprefix test-sched-run-,$(SCHED_RUN_NAMES))

$(addprefix test-sched-run-,$(SCHED_RUN_NAMES)): test-sched-run-%: $(BUILD)/sched/write_through/Vtb_sched
	$< $(SIM_ARGS) $(SCHED_ARGS_$*)

test-sched-old-read: $(BUILD)/sched/old_read/Vtb_sched
	$(call sched_runs,$<)
