# Formal proofs at small sizes, and the same properties as concurrent SVA in the simulator.
SBY ?= sby
FORMAL_BUILD = $(BUILD)/formal

# PROOFS
# Each entry is FILE.TASK of a proof file in dv/formal. The file states the size, the engine and,
# for a bounded check, the depth.
FORMAL_PROOFS = fifo.depth1 fifo.depth3 fifo.depth4 ram.write_through ram.no_collision

# A proof leaves the status line of its run. A run that ends without one, or a crash of the
# prover, is recorded as ERROR, so that the report fails.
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
SVA_RUNS = fifo ram ram_collision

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

# REPORT
# One line per proof and per simulator run. Anything but PASS fails the target.
formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_PROOFS) $(addprefix sva-,$(SVA_RUNS))))
	@bad=0; for proof in $(FORMAL_PROOFS); do \
	  file=dv/formal/$${proof%%.*}.sby; \
	  status=$$(cat $(FORMAL_BUILD)/$$proof.status); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;q}' $$file); \
	  mode=$$(sed -n 's/^mode //p' $$file); \
	  depth=$$(sed -n 's/^depth //p' $$file); \
	  case $$mode in \
	    bmc) scope="bounded, $$depth cycles";; \
	    prove) scope="full proof";; \
	    *) scope="mode $$mode";; \
	  esac; \
	  size=$$(sed -n '1s/^# //p' $$file); \
	  echo "formal $$proof: $$status, $$engine, $$scope ($$size)"; \
	  [ "$$status" = PASS ] || bad=1; \
	done; \
	for run in $(SVA_RUNS); do \
	  status=$$(cat $(FORMAL_BUILD)/sva-$$run.status 2>/dev/null || echo MISSING); \
	  echo "simulator SVA $$run: $$status"; \
	  case "$$status" in PASS*) ;; *) bad=1;; esac; \
	done; \
	exit $$bad

.PHONY: formal
