# COVERAGE
# Every simulator build is instrumented for line, branch and user coverage unless COVERAGE=0, so
# the runs of make test are the coverage runs. Each run writes its own file under
# $(COV_DIR)/runs/<test target>/, and a test target clears its folder before it runs.
COVERAGE ?= 1
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR = $(BUILD)/cov
COV_POINT_FILES = $(addprefix dv/cov/hbv_cov_,rom.sv ring.sv pages.sv sched.sv arbiter.sv dma.sv bind.sv)
# The builds without pairing and without G1 list those units but never instantiate them, and a
# bind that reaches into their sequencers fails there.
COV_PAIR_BIND = dv/cov/hbv_cov_bind_pair.sv
$(TB_NO_PAIRING): COV_PAIR_BIND =
COV_G1_BIND = dv/cov/hbv_cov_bind_g1.sv
$(TB_NO_G1): COV_G1_BIND =
$(TB_NO_PAIRING): COV_TOP_PAIR_FILES =

ifeq ($(COVERAGE),1)
COV_BUILD_FLAGS = --coverage-line --coverage-user dv/cov/coverage.vlt $(COV_POINT_FILES) $(COV_PAIR_BIND) $(COV_G1_BIND)
COV_TOP_FILES = dv/cov/hbv_cov_jobs.sv dv/cov/hbv_cov_drbg.sv $(COV_TOP_PAIR_FILES)
COV_TOP_PAIR_FILES = dv/cov/hbv_cov_transport.sv
COV_RUN_ARGS = +verilator+coverage+file+$$(mkdir -p $(COV_DIR)/runs/$@ && \
	echo $(COV_DIR)/runs/$@/$$(date +%s%N).dat)
endif

# Simulator builds follow the cover points.
COV_DEPS = dv/cov/coverage.vlt $(COV_POINT_FILES) dv/cov/hbv_cov_bind_pair.sv dv/cov/hbv_cov_bind_g1.sv \
	dv/cov/hbv_cov_jobs.sv dv/cov/hbv_cov_drbg.sv dv/cov/hbv_cov_transport.sv
ifeq ($(COVERAGE),1)
$(CSR_SIM) $(CSR_SIM_MACROS) $(DMA_SIM) $(FMUL_SIM) $(BUILD)/jobs/obj/tb_hbv_jobs $(PARSE_SIM) \
	$(XMD_SIM) $(BUILD)/seq/obj/Vtb_seq $(BUILD)/map/obj/Vtb_map \
	$(BUILD)/g1/obj/Vtb_g1 $(BUILD)/pair/obj/Vtb_pair \
	$(foreach variant,$(ORF_VARIANTS),$(ORF_BUILD)/$(variant)/tb) \
	$(foreach variant,$(PAGES_VARIANTS),$(PAGES_BUILD)/$(variant)/tb) \
	$(BUILD)/sched/write_through/Vtb_sched $(BUILD)/sched/old_read/Vtb_sched \
	$(TB_DEFAULT) $(TB_NO_PAIRING) $(TB_NO_G1): $(COV_DEPS)
endif

# Targets of make test that run the simulator, and how many runs each makes when it is not one.
# A known failure may stop before it writes its file, so its runs are merged only where present.
COV_TESTS = $(filter-out test-model test-regs-header test-sched $(KNOWN_FAIL_TESTS),$(UNIT_TESTS) $(TOP_TESTS)) \
	$(addprefix test-sched-run-,$(SCHED_RUN_NAMES))
COV_RUNS_test-csr = 2
COV_RUNS_test-orf = $(words $(ORF_VARIANTS))
COV_RUNS_test-pages = $(words $(foreach variant,$(PAGES_VARIANTS),$(PAGES_SEEDS)))
COV_RUNS_test-pair = 2
# The RAM wrapper test stops four of its six runs on an assertion, which writes no coverage file.
COV_RUNS_test-ram-collision = 2

ifeq ($(COVERAGE),1)
$(foreach test,$(COV_TESTS),$(eval $(test): cov-clear-$(test)))
endif
.PHONY: $(addprefix cov-clear-,$(COV_TESTS))
$(addprefix cov-clear-,$(COV_TESTS)): cov-clear-%:
	@rm -rf $(COV_DIR)/runs/$*

# Merge the runs of the last make test and report. This target does not run the tests.
coverage:
	@test "$(COVERAGE)" = 1 || { echo "coverage: COVERAGE=$(COVERAGE), nothing was measured" >&2; exit 1; }
	@command -v $(VERILATOR_COVERAGE) >/dev/null || { echo "coverage: $(VERILATOR_COVERAGE) not found" >&2; exit 1; }
	@set -e; missing=0; files=; \
	for run in $(foreach test,$(COV_TESTS),$(test):$(or $(COV_RUNS_$(test)),1)); do \
	  test=$${run%:*}; expect=$${run#*:}; \
	  found=$$(ls $(COV_DIR)/runs/$$test/*.dat 2>/dev/null | wc -l); \
	  if [ "$$found" -ne "$$expect" ]; then \
	    echo "coverage: $$test wrote $$found coverage files, expected $$expect" >&2; missing=1; \
	  fi; \
	  files="$$files $$(ls $(COV_DIR)/runs/$$test/*.dat 2>/dev/null || true)"; \
	done; \
	[ $$missing -eq 0 ]; \
	for test in $(KNOWN_FAIL_TESTS); do \
	  files="$$files $$(ls $(COV_DIR)/runs/$$test/*.dat 2>/dev/null || true)"; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$files; \
	$(PYTHON) dv/cov/report.py $(COV_DIR)/merged.dat --exclusions dv/cov/exclusions.txt \
		--out $(COV_DIR)/report.txt --runs $$files
