# TOP-LEVEL TESTS
TB_FILES := dv/tb/hbv_tb_pkg.sv dv/tb/hbv_tb_mem.sv dv/tb/hbv_tb_host.sv dv/tb/hbv_tb_checker.sv \
	dv/tb/hbv_tb_top.sv
TB_INCLUDES := dv/tb/hbv_tb_tests.svh dv/tb/hbv_tb_tests_transport.svh dv/tb/hbv_tb_tests_hash_g1.svh \
	dv/tb/hbv_tb_drbg.svh dv/tb/hbv_tb_tests_batch.svh dv/tb/hbv_tb_tests_stall.svh dv/tb/hbv_tb_tests_races.svh \
	dv/tb/hbv_tb_tests_admission.svh \
	dv/tb/hbv_tb_tests_drain.svh \
	dv/tb/hbv_tb_tests_curve.svh \
	dv/tb/hbv_tb_tests_stall_write.svh \
	dv/tb/hbv_tb_tests_head.svh
# The pool write checker reaches into the pair store, which the build without pairing lacks.
TB_PAIR_FILES = dv/tb/hbv_tb_pool_writes.sv
# The scalar checker reaches into the DRBG, which only the default build has. It is compiled into
# the default and long builds unless TB_SCALAR_CHECKER=0.
TB_SCALAR_CHECKER ?= 1
TB_DRBG_FLAGS =
ifeq ($(TB_SCALAR_CHECKER),1)
$(BUILD)/tb/default/hbv_tb_top $(BUILD)/tb/long/hbv_tb_top: \
	TB_DRBG_FLAGS = +define+HBV_TB_SCALAR_CHECKER dv/tb/hbv_tb_scalar_checker.sv
endif
TB_DEFAULT := $(BUILD)/tb/default/hbv_tb_top
TB_NO_PAIRING := $(BUILD)/tb/no_pairing/hbv_tb_top
TB_NO_G1 := $(BUILD)/tb/no_g1/hbv_tb_top
TB_LAYOUT := $(BUILD)/tb/layout/hbv_tb_top

TOP_TESTS += test-top-hash test-top-split test-top-abort test-top-check-g2 test-top-check-g1 \
	test-top-regs test-top-validate test-top-reset-drain test-top-no-pairing test-top-rings \
	test-top-verify test-top-verify-busy test-top-verify-rejections test-top-abort-verify test-top-mix \
	test-top-abort-pool test-top-abort-pairing test-top-abort-transport test-top-build

# Known failures, each with its reason

# Known failures that make test skips because they take too long (make known-slow)
SLOW_KNOWN_FAIL_TESTS :=
known-slow: $(TB_DEFAULT) $(TB_NO_PAIRING)
	@for target in $(SLOW_KNOWN_FAIL_TESTS); do \
		$(MAKE) --no-print-directory $$target || echo "known issue: $$target fails"; \
	done

# The default and layout builds are compiled at -O1, the builds without pairing and without G1
# without optimization.
$(TB_DEFAULT) $(TB_LAYOUT): SIM_CXX_FLAGS = $(SIM_CXX_FAST)
$(TB_NO_PAIRING): TB_PAIR_FILES =

$(BUILD)/tb/%/hbv_tb_top: $(TB_FILES) $(TB_INCLUDES) dv/tb/hbv_tb_pool_writes.sv \
		dv/tb/hbv_tb_scalar_checker.sv $(RTL_FILES)
	@mkdir -p $(BUILD)/tb/$*
	$(VERILATE) --timescale 1ns/10ps -Idv/tb --top-module hbv_tb_top -Mdir $(BUILD)/tb/$* \
		-o hbv_tb_top -f rtl/hbv_$*.f $(TB_FILES) $(TB_PAIR_FILES) $(TB_DRBG_FLAGS) $(TB_DRBG_WATCH) $(COV_TOP_FILES) \
		> $(BUILD)/tb/$*/build.log

# Each timed run gives the testbench the cycle limit of the whole run (+cycles), twice its cycles
# on seed 1 rounded up and at least 20,000. Runs outside make test take twice the cycles of their
# figure under Measured results. A run without +cycles was not timed on this tree and has only the
# limits of its waits. The other runs of test-top-stall-* and test-top-no-g1-curve have none yet.
test-top-regs: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=380000 +test=regs

test-top-rings: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=430000 +test=rings

test-top-validate: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=310000 +test=validate

test-top-hash: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=720000 +test=hash

test-top-split: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=160000 +test=split +ready=bursts

test-top-abort: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=610000 +test=abort

test-top-check-g2: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=1000000 +test=check_g2

test-top-check-g1: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=840000 +test=check_g1

test-top-no-pairing: $(TB_NO_PAIRING)
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=160000 +test=no_pairing +pairing=0

test-top-reset-drain: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=570000 +test=reset_drain

# The verify cases in flight together, but for the two longest, then the aborts
test-top-verify: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=verify +verify_short

test-top-verify-busy: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=verify_busy

# Small VERIFY_FAST and VERIFY_AGG jobs in flight together, each aborted at its own point, beside
# two VERIFY_AGG jobs that run to completion, one holding a pool page and one waiting for the pool
test-top-abort-verify: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=abort_verify

# VERIFY_AGG jobs that hold the whole pool, each aborted in its per-pair work while a VERIFY_AGG of
# two records waits for a page, then runs to completion on one that the aborted job released.
# The first two of the three abort points run here, the third in test-top-abort-pool-full.
test-top-abort-pool: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=1700000 +test=abort_pool +abort_pool_points=2

# VERIFY_FAST jobs aborted in their Miller loop and final exponentiation, up to the last cycles
# before their timed completion, then two jobs that run to completion
test-top-abort-pairing: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=abort_pairing

# Outside make test (about 1.5 million cycles): VERIFY_AGG jobs of two records aborted in their
# multi-pairing while the next one waits for their page, beside a blocker that holds the other 15
.PHONY: test-top-abort-agg-wait
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(BUILD)/tb/long/hbv_tb_top: \
	dv/tb/hbv_tb_tests_agg_abort.svh
test-top-abort-agg-wait: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=3000000 +test=abort_agg_wait

# ID and BUILD in the default build and the build without pairing
COV_RUNS_test-top-build = 2
test-top-build: $(TB_DEFAULT) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=20000 +test=build +watchdog=20000 || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=20000 +test=build +pairing=0 +watchdog=20000 || status=1; \
	exit $$status

# Page holders aborted in their Miller loop with pool STOREs in transport, each beside a VERIFY_AGG
# of two records that waits for the page and runs to completion on it. A further round, up to
# three, runs while a STORE outcome has been seen at fewer than two offsets of the flush.
test-top-abort-transport: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=abort_transport

# Nine jobs of the mix list, three in each round (jobs r, r + 40 and r + 80 in round r): each of the
# five commands and an undefined opcode
test-top-mix: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=2700000 +test=mix +mix_every=40

# Outside make test: VERIFY_AGG of 127 records, the build without G1 and the VERIFY_FAST figure.
# The 127-record jobs run on a binary of their own, compiled at -O2 for speed, one with every
# record signed and one whose last message differs from the signed one.
TB_LONG := $(BUILD)/tb/long/hbv_tb_top
$(TB_LONG): SIM_CXX_FLAGS = OPT_FAST=-O2 OPT_SLOW= OPT_GLOBAL=-O2 CXXFLAGS=-march=x86-64
$(TB_LONG): $(TB_FILES) $(TB_INCLUDES) $(TB_PAIR_FILES) dv/tb/hbv_tb_scalar_checker.sv $(RTL_FILES)
	@mkdir -p $(BUILD)/tb/long
	$(VERILATE) --timescale 1ns/10ps -Idv/tb --top-module hbv_tb_top -Mdir $(BUILD)/tb/long \
		-o hbv_tb_top -f rtl/hbv_default.f $(TB_FILES) $(TB_PAIR_FILES) $(TB_DRBG_FLAGS) $(TB_DRBG_WATCH) \
		> $(BUILD)/tb/long/build.log

test-top-verify-agg-127: $(TB_LONG)
	$(TB_LONG) $(SIM_ARGS) +cycles=41000000 +test=verify_agg_127 +case=agg_127_pairs

test-top-verify-agg-127-invalid: $(TB_LONG)
	$(TB_LONG) $(SIM_ARGS) +cycles=41000000 +test=verify_agg_127 +case=agg_127_wrong_message

test-top-no-g1: $(TB_NO_G1)
	$(TB_NO_G1) $(SIM_ARGS) +test=no_g1 +g1=0

# Outside make test: the four-context layout build, checked before it is laid out, with the
# registers, HASH_G2 and HASH_G1 tests of the default build
test-top-layout-hash: $(TB_LAYOUT)
	$(TB_LAYOUT) $(SIM_ARGS) +test=regs +contexts=4
	$(TB_LAYOUT) $(SIM_ARGS) +test=hash +contexts=4
	$(TB_LAYOUT) $(SIM_ARGS) +test=hash_g1 +contexts=4

test-top-layout-verify-fast: $(TB_LAYOUT)
	$(TB_LAYOUT) $(SIM_ARGS) +cycles=560000 +test=verify_figure +contexts=4

figure-verify-fast: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=560000 +test=verify_figure

# Rejection latency of signatures, keys and lengths in VERIFY_FAST and VERIFY_AGG
test-top-verify-rejections: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=verify_latency

# Outside make test: every verify case (about 17 minutes) and every mix job in every round
# (about 25 minutes)
test-top-verify-full: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=verify

test-top-mix-full: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=mix

# Outside make test: every batch of the batch test and all three abort points of the pool test
.PHONY: test-top-batch-full test-top-abort-pool-full
test-top-batch-full: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=5900000 +test=batch

test-top-abort-pool-full: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=2500000 +test=abort_pool

# Known failures run and report, but do not fail the test target. The binaries are built here
# first, so the recursive make never builds one while another target of this make does.
.PHONY: top-known-fail
test: top-known-fail
top-known-fail: $(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1)
	@for target in $(filter test-top-%,$(KNOWN_FAIL_TESTS)); do \
		$(MAKE) --no-print-directory $$target || echo "known issue: $$target fails"; \
	done

# Throughput of 256 HASH_G2 jobs with memory ready half of the time
perf: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=4900000 +test=perf +ready=random

# The same 256 jobs alone, then with a malformed job after each good one, in one run
perf-robust: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=11000000 +test=perf_robust +ready=random
.PHONY: $(KNOWN_FAIL_TESTS) $(SLOW_KNOWN_FAIL_TESTS) known-slow test-top-verify-agg-127 \
	test-top-verify-agg-127-invalid test-top-no-g1 figure-verify-fast test-top-layout-hash \
	test-top-layout-verify-fast test-top-verify-full test-top-mix-full perf perf-robust

# DESIGN REVIEW CASES
# Sign bits (R4), context reuse after a key table error (R6), a stale pair 0 (P1), pool pages
# (P2, P3) and host rewrites between readings (P6)
TOP_REVIEW_TESTS := test-top-sign test-top-reuse test-top-stale-pair test-top-pool test-top-rewrite
TOP_TESTS += $(TOP_REVIEW_TESTS)

test-top-sign: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=660000 +test=sign

test-top-reuse: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=720000 +test=reuse

test-top-stale-pair: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=710000 +test=stale_pair

test-top-pool: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=pool

test-top-rewrite: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=96000 +test=rewrite

# SPECIFICATION CHECKS
# One run of small checks in groups, each from its own reset. A group that fails on the design is
# listed in SPEC_KNOWN_FAIL: the main run leaves it out, and it runs alone as a known failure.
SPEC_KNOWN_FAIL :=
comma := ,
empty :=
space := $(empty) $(empty)
TOP_TESTS += test-top-spec
KNOWN_FAIL_TESTS += $(addprefix test-top-spec-,$(SPEC_KNOWN_FAIL))
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): dv/tb/hbv_tb_tests_spec.svh

test-top-spec: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=spec +spec_skip=$(subst $(space),$(comma),$(strip $(SPEC_KNOWN_FAIL)))

test-top-spec-%: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=spec +spec_only=$*

# A VERIFY_FAST, a VERIFY_AGG and a HASH_G2 run to their completion while their ring indices come
# round and are posted again with other descriptors
TOP_TESTS += test-top-ring-reuse
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): \
	dv/tb/hbv_tb_tests_ring_reuse.svh

test-top-ring-reuse: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=ring_reuse

# HASH_G1
# Directed lengths, DSTs and random messages with the idle and 4 KiB figures, rejections and bus
# errors; sixteen in flight beside a VERIFY_FAST and HASH_G2; aborts in each phase and a reset;
# the parts of the constant table
TOP_TESTS += test-top-hash-g1 test-top-hash-g1-mix test-top-hash-g1-abort test-top-hash-g1-consts

test-top-hash-g1: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=530000 +test=hash_g1

test-top-hash-g1-mix: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=hash_g1_mix +ready=random

test-top-hash-g1-abort: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=510000 +test=hash_g1_abort

test-top-hash-g1-consts: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=2000000 +test=hash_g1_consts

# Outside make test: one idle HASH_G1, then 256 of 32 bytes with memory ready half of the time
.PHONY: perf-g1
perf-g1: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=1600000 +test=perf_g1 +ready=random

# VERIFY_BATCH
# Valid and invalid batches of 1 to 16 records in flight together; every status of a signature,
# key and record at the first and last record; NO_SEED and a trusted key of order 3 around
# INSTANTIATE and UNINSTANTIATE; the builds without pairing and without G1
TOP_TESTS += test-top-batch test-top-batch-rejections test-top-batch-seed test-top-batch-absent

# The batches of 1 and 2 records, the bad signatures and the cancelling pairs, without the valid
# batches of 8 and 16 records that test-top-batch-full adds
test-top-batch: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=2500000 +test=batch +batch_short

test-top-batch-rejections: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=batch_rejections

test-top-batch-seed: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=batch_seed

COV_RUNS_test-top-batch-absent = 2
test-top-batch-absent: $(TB_NO_PAIRING) $(TB_NO_G1)
	status=0; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=20000 +test=batch_absent +pairing=0 || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=20000 +test=batch_absent +g1=0 || status=1; \
	exit $$status

# Outside make test: one VERIFY_BATCH of 127 records with compressed keys on the long build, valid
# and with the last message changed
.PHONY: test-top-batch-127 test-top-batch-127-invalid
test-top-batch-127: $(TB_LONG)
	$(TB_LONG) $(SIM_ARGS) +test=batch_127 +case=ok_127

test-top-batch-127-invalid: $(TB_LONG)
	$(TB_LONG) $(SIM_ARGS) +test=batch_127 +case=invalid_127

# PORT RACES
# DRAIN swept across the completion writes of three CHECK_G2, each point followed by a reset of
# the block alone, in the default build and the build without G1; UNINSTANTIATE swept across the
# last beat of a VERIFY_BATCH descriptor
TOP_TESTS += test-top-drain-idle test-top-uninst-race

COV_RUNS_test-top-drain-idle = 2
test-top-drain-idle: $(TB_DEFAULT) $(TB_NO_G1)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=190000 +test=drain_idle +ready=always || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=190000 +test=drain_idle +ready=always +g1=0 || status=1; \
	exit $$status

test-top-uninst-race: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=700000 +test=uninst_race +ready=always

# Host writes against the admission of one descriptor, each swept across its last beat: unlock,
# lock and DST commits against the jobs that use the table or name the slot; INSTANTIATE taking
# effect across admission, INSTANTIATE and RESEED of the instantiated DRBG, UNINSTANTIATE against
# a HASH_G2 and CTRL.ENABLE cleared
TOP_TESTS += test-top-admission-race test-top-seed-race

test-top-admission-race: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=admission_race +ready=always

test-top-seed-race: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=seed_race +ready=always

# DRAIN landed around each kind of memory request: descriptor fetches, message, key, signature and
# record reads, result and completion writes, with and without the response held, each point
# followed by a reset of the block alone, in each build with the commands it takes, after a phase
# of mixed traffic with every STATUS read checked. Result writes and later readings are placed
# once or twice, and only in the default build.
TOP_TESTS += test-top-drain-ports
COV_RUNS_test-top-drain-ports = 3
test-top-drain-ports: $(TB_DEFAULT) $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=720000 +test=drain_ports +ready=always || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=110000 +test=drain_ports +ready=always +g1=0 || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=120000 +test=drain_ports +ready=always +pairing=0 || status=1; \
	exit $$status

# Outside make test: every placement of each build at eight offsets from 12 cycles before its
# burst to 6 after it, the result writes and later readings among them. It takes over two hours
# of CPU, most of it in the result writes of the two builds compiled without optimization.
.PHONY: test-top-drain-ports-wide
test-top-drain-ports-wide: $(TB_DEFAULT) $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +test=drain_ports +ready=always +drain_wide || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +test=drain_ports +ready=always +g1=0 +drain_wide || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +test=drain_ports +ready=always +pairing=0 +drain_wide || status=1; \
	exit $$status

-include dv/tb/drbg.mk

# REJECTION LATENCY
TOP_TESTS += test-top-stall-reject test-top-no-g1-curve

# Flag, range and length rejections one job at a time, each with the beat after its deciding byte
# held for 2,000 cycles, in the default build and the build without pairing
COV_RUNS_test-top-stall-reject = 2
test-top-stall-reject: $(TB_DEFAULT) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +test=stall_reject || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +test=stall_reject +pairing=0 || status=1; \
	exit $$status

# Every kind of deciding byte of CHECK_G1 and CHECK_G2 at the first, middle and last byte of a beat
# and on each side of a 4 KiB boundary, and the keys, signatures and record lengths of the verify
# commands at their first, middle and last record, in each build with the commands it takes
TOP_TESTS += test-top-stall-probe test-top-stall-busy
COV_RUNS_test-top-stall-probe = 3
test-top-stall-probe: $(TB_DEFAULT) $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +test=stall_probe || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +test=stall_probe +g1=0 || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +test=stall_probe +pairing=0 || status=1; \
	exit $$status

# Outside make test: both stall sweeps on seeds 2 to 5 in every build that takes them
STALL_SEEDS := 2 3 4 5
STALL_SEED_ARGS = $(patsubst +verilator+seed+%,+verilator+seed+$*,$(SIM_ARGS))
.PHONY: test-top-stall-seeds $(addprefix test-top-stall-seed-,$(STALL_SEEDS))
test-top-stall-seeds: $(addprefix test-top-stall-seed-,$(STALL_SEEDS))
$(addprefix test-top-stall-seed-,$(STALL_SEEDS)): test-top-stall-seed-%: $(TB_DEFAULT) $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(STALL_SEED_ARGS) +test=stall_probe || status=1; \
	$(TB_NO_G1) $(STALL_SEED_ARGS) +test=stall_probe +g1=0 || status=1; \
	$(TB_NO_PAIRING) $(STALL_SEED_ARGS) +test=stall_probe +pairing=0 || status=1; \
	$(TB_DEFAULT) $(STALL_SEED_ARGS) +test=stall_reject || status=1; \
	$(TB_NO_PAIRING) $(STALL_SEED_ARGS) +test=stall_reject +pairing=0 || status=1; \
	exit $$status

# A descriptor's msg_len above 4096 with the second beat of its ring entry held; descriptors
# rejected from their first 16 bytes behind one that waits for a context, which sixteen HASH_G2
# jobs hold (default build only) or finished jobs keep while the completion ring is full; fetch
# errors on each beat of a ring entry (a sample of three without G1)
TOP_TESTS += test-top-stall-desc
COV_RUNS_test-top-stall-desc = 2
test-top-stall-desc: $(TB_DEFAULT) $(TB_NO_G1)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=540000 +test=stall_desc || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=23000 +test=stall_desc +g1=0 || status=1; \
	exit $$status

# Outside make test: the same test in the build without G1 with the descriptors behind sixteen
# HASH_G2 jobs and every fetch error placement (about 263,000 cycles, 630 s of CPU)
.PHONY: test-top-stall-desc-no-g1-full
test-top-stall-desc-no-g1-full: $(TB_NO_G1)
	$(TB_NO_G1) $(SIM_ARGS) +cycles=530000 +test=stall_desc +g1=0 +stall_desc_full

# Unlock, DST commit and UNINSTANTIATE after the completion of a descriptor rejected from its first
# beat, with the second beat of its entry held, then again once the entry has been read, and a
# rejected entry whose last two beats fail
TOP_TESTS += test-top-head-refusals
test-top-head-refusals: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=50000 +test=head_refusals

# Probes of every verify command at the last of 8 records, in rounds beside 12 HASH_G2 jobs until
# they have all completed
test-top-stall-busy: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=stall_busy

# Outside make test: flag, range and length faults of CHECK_G1, CHECK_G2 and of VERIFY_AGG and
# VERIFY_BATCH records, each deciding beat let go at offsets across a completion write and the
# results of a HASH_G1 and a split HASH_G2, some of them with the write response held
.PHONY: test-top-stall-write
test-top-stall-write: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=stall_write +ready=always

# NOT_ON_CURVE of a trusted key among 127 behind 12 HASH_G2 jobs, in the build without G1 and,
# for the last record alone, in the default build
COV_RUNS_test-top-no-g1-curve = 2
test-top-no-g1-curve: $(TB_NO_G1) $(TB_DEFAULT)
	status=0; \
	$(TB_NO_G1) $(SIM_ARGS) +test=no_g1_curve +g1=0 || status=1; \
	$(TB_DEFAULT) $(SIM_ARGS) +test=no_g1_curve || status=1; \
	exit $$status

# NOT_ON_CURVE of a signature, a compressed key and a trusted key in every command and build that
# takes them: on an idle engine, behind 12 HASH_G2 jobs, and with the beat after the encoding held
# for 62,000 cycles. Lists of three hold the fault at each record, and 127-record batches at the
# last.
TOP_TESTS += test-top-curve
COV_RUNS_test-top-curve = 3
test-top-curve: $(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=640000 +test=curve_reject +curve_stall || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=51000 +test=curve_reject +curve_stall +pairing=0 || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=63000 +test=curve_reject +curve_stall +g1=0 || status=1; \
	exit $$status

# Outside make test (about 230 s of CPU): the same at full length, 128 keys or 127 records with the
# fault first, in the middle and last, in the default build and the build without G1
.PHONY: test-top-curve-long test-top-curve-long-default test-top-curve-long-no-g1
test-top-curve-long: test-top-curve-long-default test-top-curve-long-no-g1

test-top-curve-long-default: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +test=curve_reject +curve_long +curve_stall

test-top-curve-long-no-g1: $(TB_NO_G1)
	$(TB_NO_G1) $(SIM_ARGS) +test=curve_reject +curve_long +curve_stall +g1=0

# RESTART written from 14 cycles before to 8 after a completion write's error response and a
# descriptor read's failing last beat, the same against OKAY responses, and RESTART of running
# queues, idle and with jobs in flight. The builds without G1 and without pairing run the offsets
# from 3 before to 2 after (+restart_near) and leave out the jobs in flight, because their
# testbenches are compiled without optimization. Their whole sweeps run in test-top-restart-full.
TOP_TESTS += test-top-restart
COV_RUNS_test-top-restart = 3
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): dv/tb/hbv_tb_tests_restart.svh

test-top-restart: $(TB_DEFAULT) $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=170000 +test=restart +ready=always || status=1; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=36000 +test=restart +ready=always +g1=0 +restart_near || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=36000 +test=restart +ready=always +pairing=0 +restart_near \
		|| status=1; \
	exit $$status

# Outside make test: the whole sweep in the builds without G1 and without pairing
.PHONY: test-top-restart-full
test-top-restart-full: $(TB_NO_G1) $(TB_NO_PAIRING)
	status=0; \
	$(TB_NO_G1) $(SIM_ARGS) +cycles=170000 +test=restart +ready=always +g1=0 || status=1; \
	$(TB_NO_PAIRING) $(SIM_ARGS) +cycles=170000 +test=restart +ready=always +pairing=0 || status=1; \
	exit $$status

# RANDOM RING STRESS
# Short descriptors in random batches against held and failing descriptor beats, failing
# completion writes with their responses held, RESTARTs near the errors, a completion ring held
# full and aborts of tags in admission
TOP_TESTS += test-top-ring-random
$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1) $(TB_LAYOUT) $(TB_LONG): dv/tb/hbv_tb_tests_ring_random.svh

test-top-ring-random: $(TB_DEFAULT)
	$(TB_DEFAULT) $(SIM_ARGS) +cycles=560000 +test=ring_random

# Outside make test: 60 batches, valid hashes among them, on seeds 1 to 4 (16 to 24 minutes of CPU
# a seed)
RING_RANDOM_SEEDS := 1 2 3 4
.PHONY: test-top-ring-random-long
test-top-ring-random-long: $(TB_DEFAULT)
	status=0; \
	for seed in $(RING_RANDOM_SEEDS); do \
		$(TB_DEFAULT) $(patsubst +verilator+seed+%,+verilator+seed+$$seed,$(SIM_ARGS)) +cycles=5600000 +test=ring_random \
			+ring_random_long || status=1; \
	done; \
	exit $$status
