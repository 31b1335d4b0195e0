# RTL runs in Poppy from unknown state, in four states with every assertion on.
POPPY ?= poppy
SIM4_THREADS ?= 2

.PHONY: sim4-hash
test: sim4-hash

# The default build through reset and one HASH_G2 job against the model's result. Poppy exits 1
# on $error or a failed assertion. The log is searched as well, and the run passes only with the
# testbench's closing line and no failed check.
sim4-hash:
	@command -v $(POPPY) >/dev/null || { echo "sim4-hash: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/sim4
	@log=$(BUILD)/sim4/hash.log; \
	$(POPPY) sim --timescale 1ns/10ps --seed 1 --threads $(SIM4_THREADS) \
	  --build-threads $(SIM4_THREADS) -Irtl/pkg -f rtl/hbv_default.f -Idv/tb $(TB_FILES) \
	  --top hbv_tb_top +test=hash +hash_one > $$log 2>&1; \
	status=$$?; tail -5 $$log; \
	if grep -q -E '^ERROR|assertion failed' $$log; then \
	  echo "sim4-hash: errors or failed assertions in $$log" >&2; status=1; \
	fi; \
	if ! grep -q -E '^[0-9]+ passed, 0 failed$$' $$log; then \
	  echo "sim4-hash: no passing summary in $$log" >&2; status=1; \
	fi; \
	exit $$status

# The DRBG unit testbench from unknown state, on the model's streams. The forced self-test failure
# and the resets run here in four states as well.
.PHONY: sim4-drbg
test: sim4-drbg

sim4-drbg:
	@command -v $(POPPY) >/dev/null || { echo "sim4-drbg: simulator not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/sim4/drbg
	$(PYTHON) dv/units/drbg/drbg_vectors.py --seed $(SEED) --out $(BUILD)/sim4/drbg
	@log=$(BUILD)/sim4/drbg.log; \
	$(POPPY) sim --timescale 1ns/10ps --seed $(SEED) --threads $(SIM4_THREADS) \
	  --build-threads $(SIM4_THREADS) -Irtl/pkg rtl/pkg/hbv_pkg.sv rtl/common/hbv_sha256_round.sv \
	  -f rtl/drbg/drbg.f dv/units/drbg/tb_drbg.sv --top tb_drbg +vectors=$(BUILD)/sim4/drbg \
	  > $$log 2>&1; \
	status=$$?; tail -1 $$log; \
	if grep -q -E '^ERROR|assertion failed' $$log; then \
	  echo "sim4-drbg: errors or failed assertions in $$log" >&2; status=1; \
	fi; \
	if ! grep -q -E '^[0-9]+ passed, 0 failed$$' $$log; then \
	  echo "sim4-drbg: no passing summary in $$log" >&2; status=1; \
	fi; \
	exit $$status
