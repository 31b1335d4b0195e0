SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)
SEED ?= 1

# RTL FILE LISTS
BUILDS := default no_pairing no_g1
RTL_FILES = $(wildcard rtl/*/*.sv rtl/*/*.f)

# SIMULATION
# Random initial state of every variable, assertions on, fixed seeds.
VERILATE = $(VERILATOR) --binary --timing --assert --verilate-jobs $(JOBS) -Wno-fatal -Wno-lint \
	-Wno-style --x-assign unique --x-initial unique -Werror-USERERROR -Werror-USERFATAL -Irtl/pkg \
	-MAKEFLAGS "$(SIM_CXX_FLAGS)" $(if $(filter -j%,$(MAKEFLAGS)),,--build-jobs $(JOBS)) $(COV_BUILD_FLAGS)
SIM_ARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) $(COV_RUN_ARGS)

# Under `make -jN` the C++ of a simulator build takes its jobs from this make's job server, so N
# bounds all compiles together; under plain `make` a build compiles JOBS files at once. The code
# is built for the generic x86-64 target, never for the build host, and goes through ccache where
# the machine has one. The cache is shared by every build folder, mutant copies included, so the
# runtime library and unchanged modules are compiled once. Testbenches whose runs take seconds are
# compiled without optimization. Those whose runs take minutes get SIM_CXX_FAST. At -O1 the
# top-level testbench built in two thirds of the time it took at -Os and ran 2.5% slower, and the
# G1 and pairing testbenches built and ran faster than at -Os.
SIM_CXX_FLAGS = OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0 CXXFLAGS=-march=x86-64
SIM_CXX_FAST = OPT_FAST=-O1 OPT_SLOW= OPT_GLOBAL=-O1 CXXFLAGS=-march=x86-64
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

ELAB_TOPS ?= hbv_top

UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL_TESTS :=
include $(sort $(wildcard dv/units/*/unit.mk))
-include dv/tb/top.mk
-include dv/cov/coverage.mk
-include dv/formal/formal.mk
-include tools/tools.mk

.PHONY: all lint test elab coverage formal mutants mutant-proofs perf clean $(UNIT_TESTS) $(TOP_TESTS)

all: lint test elab

# LINT
LINT_TOP ?= hbv_top
lint: $(addprefix $(BUILD)/lint/verilator-,$(BUILDS)) $(addprefix $(BUILD)/lint/slang-,$(BUILDS))

$(BUILD)/lint/verilator-%: rtl/hbv_%.f rtl/lint.vlt $(RTL_FILES)
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/hbv_$*.f $(if $(LINT_TOP),--top-module $(LINT_TOP),-Wno-MULTITOP)
	@touch $@

# Waivers: the package serves every unit, so each build leaves parts of it unused. Case
# statements on enumerations close with a default item rather than listing every value.
SLANG_WAIVERS = -Wno-unused-package-parameter -Wno-unused-package-typedef \
	-Wno-unused-package-subroutine -Wno-case-enum-explicit $(if $(LINT_TOP),,-Wno-missing-top)

$(BUILD)/lint/slang-%: rtl/hbv_%.f $(RTL_FILES)
	@mkdir -p $(BUILD)/lint
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f rtl/hbv_$*.f $(if $(LINT_TOP),--top $(LINT_TOP),)
	@touch $@

# TESTS
# Under make -jN the longest runs are started first, so that no core is left with one long run at
# the end. Make starts the prerequisites in list order and passes over those whose testbench is
# still being built, so the top-level tests come first: the unit tests then fill the cores while
# the top-level testbenches are built, and the next pass starts the long top-level runs. The order
# is that of their CPU times in one run of make -j2 test (test-top-mix 291 s, test-top-abort-pool
# 256 s, test-top-verify 236 s, down to 55 s for test-top-reset-drain), with the hash to G1 runs,
# the longer ring reuse run and test-top-stall-desc (62 s) placed by their own times, and test-orf,
# whose recipe builds its three testbenches, leads the unit tests. test-top-drbg-abort (438 s)
# leads, and the short forms of test-top-batch (276 s) and test-top-abort-pool (179 s) are placed
# by their own times.
LONG_TESTS := test-top-drbg-abort test-top-batch-mix test-top-drbg-selftest test-top-drbg-commands \
	test-top-mix test-top-batch test-top-verify test-top-drain-ports test-top-no-g1-curve \
	test-top-batch-seed test-top-abort-transport test-top-abort-pairing test-top-abort-pool \
	test-top-verify-busy test-top-ring-reuse test-top-hash-g1-mix test-top-batch-rejections \
	test-top-curve test-top-ring-random test-top-restart test-top-drbg-reset test-top-pool \
	test-top-check-g2 test-top-check-g1 test-top-abort-verify test-top-hash-g1-consts test-top-hash \
	test-top-reuse test-top-stale-pair test-top-sign test-top-no-pairing test-top-verify-rejections \
	test-top-abort test-top-hash-g1-abort test-top-hash-g1 test-top-drbg-regs test-top-drain-idle \
	test-top-uninst-race test-top-stall-probe test-top-stall-desc test-top-stall-reject \
	test-top-admission-race test-top-reset-drain test-orf test-g1 test-g2 test-drbg test-pair \
	test-sched test-map
test: $(filter $(TOP_TESTS),$(LONG_TESTS)) $(TOP_TESTS) $(filter $(UNIT_TESTS),$(LONG_TESTS)) \
		$(UNIT_TESTS)
	@echo "known issues (failing tests that do not fail this target): $(if $(KNOWN_FAIL_TESTS),$(KNOWN_FAIL_TESTS),none)"
	@echo "known issues skipped here because they run too long (make known-slow): $(if $(SLOW_KNOWN_FAIL_TESTS),$(SLOW_KNOWN_FAIL_TESTS),none)"

clean:
	rm -rf $(BUILD)

# MUTANTS
# Units whose own tests pass; their rows of the mutant table run in CI. MUTANT_ROWS (for example
# "M17 M32") runs those rows alone, with the proofs of the chosen rows that survive.
# The equivalence proofs run beside the rows, and their report follows that of the rows. They took
# 56 s on one core, which the rows would otherwise wait for. The target fails when either fails.
MUTANT_UNITS ?= fmul csr dma xmd parse orf jobs g2 sched seq pair g1 map top drbg
MUTANT_ROWS ?=
mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then echo "mutants: no unit has drawn mutants" >&2; exit 1; fi
	@mkdir -p $(BUILD)/mutants
	PROOF_JOBS=$(JOBS) bash dv/mutants/prove.sh $(MUTANT_ROWS) > $(BUILD)/mutants/proofs.log 2>&1 & \
	proofs=$$!; \
	bash dv/mutants/run.sh $(if $(strip $(MUTANT_ROWS)),$(MUTANT_ROWS),$(MUTANT_UNITS)); rows=$$?; \
	wait $$proofs; proved=$$?; \
	cat $(BUILD)/mutants/proofs.log; \
	[ $$rows -eq 0 ] && [ $$proved -eq 0 ]

mutant-proofs:
	PROOF_JOBS=$(JOBS) bash dv/mutants/prove.sh $(MUTANT_ROWS)
