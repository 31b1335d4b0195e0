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

figure-batch-rejections: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=batch_reject_figures

figure-scalar-latency: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=drbg_latency
