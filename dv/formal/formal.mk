SBY ?= sby
FORMAL_BUILD = $(BUILD)/formal

# PROOFS
# Each entry is FILE.TASK of a proof file in dv/formal. The file states the size, the engine and,
# for a bounded check, the depth. The longest tasks come first, so that make -j starts them first
# and the short ones fill the other slots. On two cores sched.bmc took 158 s, sched.mul 95 s,
# dma.prove 38 s, arbiter.age 30 s and the others 21 s or less.
FORMAL_PROOFS = sched.bmc sched.mul dma.prove arbiter.age jobs.prove arbiter.requesters jobs.cover \
	dma.cover dma.bmc pages.owner pages.wait pages.cover pages.order fifo.depth4 fifo.depth3 \
	ram.no_collision fifo.depth1 ram.write_through

# Tasks that take too long for CI, run by make formal-deep. sched.reach fails when its one cover
# point (c_forward_multiply) is not reached within its depth.
FORMAL_DEEP = sched.deep sched.reach jobs.commit

# The scheduler's cover task is left out of both targets, because the smtbmc engine takes
# minutes per step beyond step 9: sby -f dv/formal/sched.sby cover

# A proof leaves the status line of its run. A run that ends without one, or a crash of the
# prover, is recorded as ERROR, so that the report fails. A counterexample found by abc bmc3 also
# ends as ERROR, because sby fails to convert its trace; rerun that task with smtbmc for a trace.
$(FORMAL_BUILD)/%.status: dv/formal/formal.mk $(RTL_FILES) $(wildcard dv/formal/*.sv dv/formal/*.sby)
	@mkdir -p $(FORMAL_BUILD)
	@proof=$*; file=dv/formal/$${proof%%.*}.sby; task=$${proof#*.}; \
	rm -rf $(FORMAL_BUILD)/$$proof; \
	$(SBY) -f $$file $$task -d $(FORMAL_BUILD)/$$proof > $(FORMAL_BUILD)/$$proof.log 2>&1; \
	status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$proof/status 2>/dev/null); \
	echo "$${status:-ERROR}" > $@

# SIMULATOR RUNS
# Each run binds the property modules of dv/formal into a unit and drives it from a testbench on
# a fixed seed. A run passes when the simulator reports no failure, or, where SVA_EXPECT names an
# assertion, when the run fails on that assertion and no other. The simulator's rule for
# sva-RUN.status is in tools/, and without it no run can pass.
SVA_RUNS = fifo ram ram_collision pages pages_layout dma jobs sched sched_chain sched_hold sched_old_read

SVA_TOP_fifo = tb_formal_fifo
SVA_FILES_fifo = rtl/common/hbv_fifo.sv dv/formal/hbv_fifo_props.sv dv/formal/hbv_fifo_bind.sv \
	dv/formal/tb_formal_fifo.sv

SVA_TOP_ram = tb_formal_ram
SVA_FILES_ram = rtl/common/hbv_ram_1r1w.sv dv/formal/hbv_ram_1r1w_props.sv \
	dv/formal/hbv_ram_1r1w_bind.sv dv/formal/tb_formal_ram.sv

# The testbench reads one word of the read-first array in the cycle it writes it, and both the
# wrapper's own collision check and the bound one must stop the run.
SVA_TOP_ram_collision = tb_formal_ram
SVA_FILES_ram_collision = $(SVA_FILES_ram)
SVA_ARGS_ram_collision = +collide
SVA_EXPECT_ram_collision = a_collision_flagged a_no_collision

# Unit testbenches, with the property modules bound into the units. The scheduler runs are the
# random mix, the dependency chains of Fp2 products and the bank holds, and the build timed for
# an operand store without write-through.
SVA_TOP_pages = tb_pair_pages
SVA_FILES_pages = rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv dv/formal/hbv_pair_pages_props.sv \
	dv/formal/hbv_pair_pages_bind.sv dv/units/pages/tb_pair_pages.sv
SVA_ARGS_pages = +seed=$(SEED)
SVA_TOP_pages_layout = tb_pair_pages
SVA_FILES_pages_layout = +define+TB_CFG=HBV_CFG_LAYOUT $(SVA_FILES_pages)
SVA_ARGS_pages_layout = +seed=$(SEED)

SVA_TOP_dma = tb_hbv_dma
SVA_FILES_dma = rtl/pkg/hbv_pkg.sv -f rtl/dma/dma.f dv/formal/hbv_dma_props.sv \
	dv/formal/hbv_dma_bind.sv dv/units/dma/axi_mem_model.sv dv/units/dma/tb_hbv_dma.sv

SVA_TOP_jobs = tb_hbv_jobs
SVA_FILES_jobs = rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv \
	-f rtl/jobs/jobs.f dv/formal/hbv_jobs_props.sv dv/formal/hbv_jobs_bind.sv \
	dv/formal/hbv_fifo_props.sv dv/formal/hbv_fifo_bind.sv dv/formal/hbv_ram_1r1w_props.sv \
	dv/formal/hbv_ram_1r1w_bind.sv dv/units/jobs/tb_jobs_ref_pkg.sv \
	dv/units/jobs/tb_jobs_build.sv dv/units/jobs/tb_hbv_jobs.sv

SVA_TOP_sched = tb_sched
SVA_FILES_sched = rtl/pkg/hbv_pkg.sv -f rtl/sched/sched.f dv/formal/hbv_sched_props.sv \
	dv/formal/hbv_sched_arbiter_props.sv \
	dv/formal/hbv_sched_bind.sv dv/units/sched/tb_sched.sv
SVA_ARGS_sched = +mode=random +flush=300 +seed=$(SEED)
SVA_TOP_sched_chain = tb_sched
SVA_FILES_sched_chain = $(SVA_FILES_sched)
SVA_ARGS_sched_chain = +mode=chain +kind=fp2 +ops=300 +seed=$(SEED)
SVA_TOP_sched_hold = tb_sched
SVA_FILES_sched_hold = $(SVA_FILES_sched)
SVA_ARGS_sched_hold = +mode=hold +kind=fp2 +ops=600 +seed=$(SEED)
SVA_TOP_sched_old_read = tb_sched
SVA_FILES_sched_old_read = +define+SCHED_OLD_READ $(SVA_FILES_sched)
SVA_ARGS_sched_old_read = +mode=random +seed=$(SEED)

# REPORT
# One line per proof and per simulator run. Anything but PASS fails the target, and its status
# is removed so that the next run repeats it. The first line of a proof file gives the size that
# its tasks share, and a comment line "# TASK: ..." what one task adds to it.
define formal_report
@bad=0; for proof in $(1); do \
  file=dv/formal/$${proof%%.*}.sby; task=$${proof#*.}; \
  option() { sed -n "s/^\($$task: \)\{0,1\}$$1 //p" $$file | tail -1; }; \
  status=$$(cat $(FORMAL_BUILD)/$$proof.status); \
  engine=$$(sed -n '/^\[engines\]/,/^\[/p' $$file | sed -n "s/^\($$task: \)\{0,1\}\(smtbmc\|abc\|btor\)/\2/p" | head -1); \
  mode=$$(option mode); depth=$$(option depth); \
  case $$mode in \
    bmc) scope="bounded, $$depth cycles";; \
    cover) scope="cover, $$depth cycles";; \
    prove) scope="full proof";; \
    *) scope="mode $$mode";; \
  esac; \
  size=$$(sed -n '1s/^# //p' $$file); \
  part=$$(sed -n "s/^# $$task: //p" $$file); \
  [ -n "$$part" ] && size="$$size; $$part"; \
  echo "formal $$proof: $$status, $$engine, $$scope ($$size)"; \
  [ "$$status" = PASS ] || { bad=1; rm -f $(FORMAL_BUILD)/$$proof.status; }; \
done; \
for run in $(2); do \
  status=$$(cat $(FORMAL_BUILD)/sva-$$run.status 2>/dev/null || echo MISSING); \
  echo "simulator SVA $$run: $$status"; \
  case "$$status" in PASS*) ;; *) bad=1; rm -f $(FORMAL_BUILD)/sva-$$run.status;; esac; \
done; \
exit $$bad
endef

FORMAL_STATUS = $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_PROOFS) $(addprefix sva-,$(SVA_RUNS))))

formal: $(FORMAL_STATUS)
	$(call formal_report,$(FORMAL_PROOFS),$(SVA_RUNS))

# The runs alone, without the report. Their recipes record every outcome in the status file and
# do not fail, so CI can give them the job slots that make test leaves idle and still tell a
# failed test from a failed proof. make formal then reports from the status files.
formal-runs: $(FORMAL_STATUS)

formal-deep: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_DEEP)))
	$(call formal_report,$(FORMAL_DEEP),)

.PHONY: formal formal-deep formal-runs
