# Simulator runs of the concurrent SVA in dv/formal: Poppy, one run per entry of SVA_RUNS.
POPPY ?= poppy

# Poppy exits 1 on $error or a failed assertion, and names each failed assertion by its scope.
# A run with SVA_EXPECT passes only when it fails on that assertion and on no other.
$(FORMAL_BUILD)/sva-%.status: dv/formal/formal.mk $(RTL_FILES) $(wildcard dv/formal/*.sv dv/units/*/*.sv)
	@mkdir -p $(FORMAL_BUILD)
	@command -v $(POPPY) >/dev/null || { echo "ERROR simulator not found" > $@; exit 0; }; \
	log=$(FORMAL_BUILD)/sva-$*.log; \
	$(POPPY) sim $(SVA_FILES_$*) --top $(SVA_TOP_$*) --seed $(SEED) $(SVA_ARGS_$*) > $$log 2>&1; \
	rc=$$?; expect="$(SVA_EXPECT_$*)"; \
	failed=$$(grep -A1 'assertion failed' $$log | sed -n 's/.*Scope: *[^ ]*\.\([A-Za-z0-9_]*\).*/\1/p' | sort -u); \
	errors=$$(grep -c '^ERROR' $$log); \
	if [ -z "$$expect" ]; then \
	  if [ $$rc -eq 0 ] && [ $$errors -eq 0 ]; then echo PASS > $@; \
	  else echo "FAIL exit $$rc $$(echo $$failed)" > $@; fi; \
	elif [ $$rc -ne 0 ] && [ "$$(echo $$failed)" = "$$expect" ]; then \
	  echo "PASS (stops on $$expect as intended)" > $@; \
	else \
	  echo "FAIL exit $$rc, failed: $$(echo $$failed), expected $$expect alone" > $@; \
	fi
