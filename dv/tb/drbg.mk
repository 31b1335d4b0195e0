# DRBG COMMANDS AND BATCH TRAFFIC
TB_DRBG_INCLUDES := dv/tb/hbv_tb_tests_drbg.svh dv/tb/hbv_tb_tests_batch_perf.svh
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): $(TB_DRBG_INCLUDES)

# The watch on hbv_drbg is bound into the unit, so a build without it compiles the watch unused.
# Its package comes ahead of the testbench top, which imports it.
TB_FILES := $(filter-out dv/tb/hbv_tb_top.sv,$(TB_FILES)) dv/tb/hbv_tb_drbg_watch.sv dv/tb/hbv_tb_top.sv
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): dv/tb/hbv_tb_drbg_watch.sv
TB_DRBG_WATCH = +define+HBV_TB_DRBG_WATCH
$(TB_NO_PAIRING) $(TB_NO_G1): TB_DRBG_WATCH =

# Register rules; INSTANTIATE, RESEED and UNINSTANTIATE against running batch jobs; a failed
# self-test while jobs wait; aborts and resets around a generate call; batch jobs in a mix
TOP_TESTS += test-top-drbg-regs test-top-drbg-commands test-top-drbg-selftest test-top-drbg-abort \
	test-top-drbg-reset test-top-batch-mix

test-top-drbg-regs: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=590000 +test=drbg_regs

test-top-drbg-commands: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=3400000 +test=drbg_commands

test-top-drbg-selftest: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=1900000 +test=drbg_selftest

test-top-drbg-abort: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=drbg_abort

test-top-drbg-reset: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=drbg_reset

test-top-batch-mix: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=1900000 +test=batch_mix +ready=random

# Outside make test: batch throughput against VERIFY_AGG and with malformed batches, the
# rejections of the 127th record, and the scalar latency
.PHONY: perf-batch figure-batch-rejections figure-scalar-latency
perf-batch: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=perf_batch +ready=random

# The three parts of perf-batch side by side, each from its own reset, then the checks on the
# figures they leave in PERF_BATCH_DIR. The memory model draws another ready pattern in each part,
# so a figure can differ from that of perf-batch by that noise alone.
PERF_BATCH_DIR = $(BUILD)/perf-batch
PERF_BATCH_PARTS = batch agg robust
.PHONY: perf-batch-parts
perf-batch-parts: $(TB_DEFAULT)
	@rm -rf $(PERF_BATCH_DIR) && mkdir -p $(PERF_BATCH_DIR)
	@status=0; pids=; \
	for part in $(PERF_BATCH_PARTS); do \
		$(TB_DEFAULT) $(SIM_ARGS) +test=perf_batch +ready=random +perf_part=$$part \
			+perf_dir=$(PERF_BATCH_DIR) > $(PERF_BATCH_DIR)/$$part.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for part in $(PERF_BATCH_PARTS); do \
		echo "perf-batch part $$part:"; grep -E "figure:|perf-batch:|FAIL|passed,|fatal|Error" $(PERF_BATCH_DIR)/$$part.log; \
	done; \
	$(TB_DEFAULT) $(SIM_ARGS) +test=perf_batch +perf_part=compare +perf_dir=$(PERF_BATCH_DIR) || status=1; \
	exit $$status

figure-batch-rejections: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=batch_reject_figures

figure-scalar-latency: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=drbg_latency
