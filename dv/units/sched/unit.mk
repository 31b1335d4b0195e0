SCHED_TB_DIR := dv/units/sched
SCHED_SOURCES = rtl/pkg/hbv_pkg.sv $(shell grep -v '^//' rtl/sched/sched.f) $(SCHED_TB_DIR)/tb_sched.sv
SCHED_RUNS = \
	"+mode=random +seed=$(SEED)" \
	"+mode=random +flush=300 +seed=$$(( $(SEED) + 1 ))" \
	"+mode=turn +seed=$(SEED)" \
	"+mode=chain +kind=fp +ops=300 +seed=$(SEED)" \
	"+mode=chain +kind=fp2 +ops=300 +seed=$(SEED)" \
	"+mode=hold +ops=600 +seed=$(SEED)" \
	"+mode=hold +kind=fp2 +ops=600 +seed=$(SEED)"

UNIT_TESTS += test-sched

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

.PHONY: test-sched test-sched-old-read
test-sched: $(BUILD)/sched/write_through/Vtb_sched
	$(call sched_runs,$<)

test-sched-old-read: $(BUILD)/sched/old_read/Vtb_sched
	$(call sched_runs,$<)
