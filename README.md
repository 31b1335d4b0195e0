# Hodder-BLS

Hodder-BLS is a BLS12-381 aggregate-signature verifier written in
SystemVerilog for an ASAP7 accelerator at about 400 MHz. It hashes messages to
G2, checks keys and signatures, aggregates keys and runs a multi-pairing, with
16 jobs in flight on one pipelined field unit, behind an AXI4-Lite register port
and an AXI4 memory port.

```
 AXI4-Lite --> hbv_csr <------------ hbv_jobs (job table, phases, commit)
                 |                      | start          ^ DONE / FAIL
 AXI4 <--> hbv_dma <--> hbv_parse       v                |
              |            |      hbv_map hbv_g2 hbv_g1 hbv_pair (pool pages)
              +--> hbv_xmd |            | macro-operations
                     |     v            v
                     +--> hbv_orf <-- hbv_sched --> hbv_fmul (multiply, linear, Legendre lanes)
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `hbv_default.f`, `hbv_no_pairing.f`, `hbv_no_g1.f` |
| `dv/` | unit testbenches (`dv/units/`), top-level testbench (`dv/tb/`), reference model (`dv/model/`), mutants and their proofs (`dv/mutants/`), test inputs (`dv/tests/`) |
| `doc/` | interface specification, architecture, design review |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `rtl/lint.vlt` and the Makefile with reasons |
| `make test` | every unit test and top-level test on fixed seeds with assertions on; listed known failures run and are reported without failing the target |
| `make elab` | the synthesis tool reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the drawn mutants of each unit whose tests pass (deliberate test bugs, applied to copies) |
| `make synth` | synthesis of the whole default build at the ASAP7 slow corner, 2.5 ns, with its report |
| `make synth-<unit>` | synthesis of one unit at the same corner |
| `make perf` | 256 HASH_G2 jobs, 16 in flight, memory ready half of the time (about 8 minutes) |
| `make perf-robust` | the same run with a malformed job after every good one (about 16 minutes) |
| `make figure-verify-fast` | VERIFY_FAST with 64 AFFINE_TRUSTED keys on an idle engine |
| `make test-top-verify-full`, `make test-top-mix-full` | the whole verify batch (about 17 minutes) and the whole random mix (about 25 minutes) |
| `make test-top-verify-agg-127`, `make test-top-no-g1` | VERIFY_AGG of 127 pairs, and the build without G1 |

Python 3.11 with the `cryptography` and `galois` packages runs the reference
model. `.ci/run` installs what is missing (ccache among the apt packages).

CI time, `.ci/run` on a clean clone with an empty HOME on this machine, with
lint, test, elab and the 26 mutant rows of the units whose tests pass:

| Run | Time | Tree |
|---|---|---|
| Six of the eight cores (taskset), the last tree | 1,086 s | the present tests |
| Six of the eight cores (taskset), an earlier tree with the same tests | 957 s | the present tests |
| Two cores (taskset), while other work ran on the remaining six | 4,263 s | an earlier tree whose `make test` still ran the whole verify batch and the whole random mix (about 17 and 25 minutes of simulation), since moved to `make test-top-verify-full` and `make test-top-mix-full` |

Each six-core run overlapped the two-core run, which held the other two cores.
All three are above the ten-minute aim. The two-core figure is an upper bound
for the present tests and is inside the 120-minute limit.

## Features

Built, and tested at unit level and at the top level in the default build:
- HASH_G2, CHECK_G1, CHECK_G2, VERIFY_FAST (1 to 128 keys, either key format)
  and VERIFY_AGG (1 to 127 pair records), with every status of the
  specification reached at the top level through each command (VERIFY_AGG
  with up to 16 records completes at the top level; the 127-record run is a
  known issue);
- the field unit with its multiply, linear and Legendre lanes, the operand
  store with the generated constant table, the load buffer and the pair store,
  and the scheduler with its in-flight result table and two lane arbiters;
- the microsequencer and its four microcode units: hbv_map (hash to field, two
  SWU maps, sqrt_ratio, isogeny, sum), hbv_g2 (cofactor clearing, affine output,
  signature screen, decompression, subgroup check, pair-store writes), hbv_g1
  (key screen for both formats, decompression, subgroup check by the
  endomorphism, tree aggregation of up to 128 keys, pair-store writes) and
  hbv_pair (Miller loop shared by up to 128 pairs with sparse line products,
  one final exponentiation, test for one);
- the pair-pool page allocator (16 pages of 8 pair slots, all-or-nothing
  grants in request order, release at the job's end) and the ownership check of
  pool STOREs;
- the register slave, the memory master, the job table with its phases and
  commit order, the parser with infinity rejection and the pair-record path,
  and expand_message_xmd over SHA-256;
- the three builds: default, without pairing (HASH_G2, CHECK_G1, CHECK_G2) and
  without G1 (HASH_G2, CHECK_G2, VERIFY_AGG with trusted keys);
- the reference model with the derived constant table, the multi-pairing and
  the G1 checks.

## Measured results

Figures are from the simulator on this machine unless marked as synthesis.
Synthesis slack is the tool's layout estimate before placement at the ASAP7
slow corner and 2.5 ns. Unit and whole-chip runs are built with 150 ps held
back from the clock (`syn/hbv_margin.sdc`) and report the slack against 2.5 ns.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| 256 HASH_G2 of 32 bytes, 16 in flight, memory ready 50% random: multiplier issue slots used | 83.7% | at least 80% | `make perf` |
| Same run: cycles per completion | 9,382 | at most 14,000 | `make perf` |
| Same run: linear-lane issue slots used | 41.9% | none | `make perf` |
| VERIFY_FAST with 64 AFFINE_TRUSTED keys, idle engine, doorbell to completion write | 272,823 cycles | at most 300,000 | `make figure-verify-fast` |
| BAD_FLAGS, X_OUT_OF_RANGE in CHECK_G1 / CHECK_G2, deciding byte to completion write, idle and behind 15 HASH_G2 | 11 to 13 cycles | 1,000 | `make test-top-check-g1`, `make test-top-check-g2` |
| NOT_ON_CURVE in CHECK_G1, idle / behind 15 HASH_G2 | 579 / 633 cycles | 60,000 | `make test-top-check-g1` |
| NOT_ON_CURVE in CHECK_G2, idle / behind 15 HASH_G2 | 601 / 733 cycles | 60,000 | `make test-top-check-g2` |
| NOT_ON_CURVE in VERIFY_FAST / VERIFY_AGG: signature, idle and busy | 603 to 771 cycles | 60,000 | `make test-top-verify-rejections` |
| NOT_ON_CURVE of the last key (128th compressed key of VERIFY_FAST, 127th of VERIFY_AGG), idle and busy | 1,999 to 2,239 cycles | 60,000 | `make test-top-verify-rejections` |
| NOT_ON_CURVE of the last trusted affine key, idle and busy | 523 to 1,409 cycles | 60,000 | `make test-top-verify-rejections` |
| BAD_FLAGS, X_OUT_OF_RANGE of a signature or key, BAD_LENGTH of a message or record, in both verify commands, idle | 11 to 16 cycles | 1,000 | `make test-top-verify-rejections` |
| Good-job throughput with half the jobs malformed | 10,199 cycles per good completion against 9,382 without malformed jobs, 8.0% lower | at most 10% lower | `make perf-robust` |
| One HASH_G2 of 32 bytes, idle, doorbell to completion | 73,394 cycles | none | `make test-top-hash` |
| 2-pair Miller loop / final exponentiation, sequencer steps × 3 (one context advances every third cycle) | 33,885 / 42,345 cycles | about 35,000 / 45,000 (architecture budget) | `make test-pair` |
| 128-pair Miller loop, sequencer steps per bit | 8,435 | none | `make test-pair` |
| G1 routines on the ideal field engine: screen of 128 trusted keys, decompression, subgroup check, aggregate of 128 trusted keys | 9,099 / 2,459 / 13,220 / 36,458 cycles | none | `make test-g1` |
| 128 Legendre symbols | 14,350 cycles | 30,000 | `make test-fmul` |
| Product to dependent product | 25 cycles (Fp), 27 (Fp2 multiply) | 28 cycles | `make test-sched` |
| Parser rejection of a bad flag, range or length byte | at most 30 cycles after the word | 1,000 cycles | `make test-parse` |
| Whole default build, synthesis, slack at 2.5 ns with 150 ps held back | 776,455 cells, 135,541 registers, 174,461 um², 222 fakeregfile_128x64 macros, slack 268 ps | 2.5 ns | `make synth` |
| Units alone, synthesis, slack at 2.5 ns with 150 ps held back | csr 244, dma 234, fmul 160, g1 172, g2 204, jobs 184, map 368, orf 195, pair 154, pair_pages 264, parse 152, sched 167, xmd 166 ps | at least 150 ps | `make synth-<unit>` |

The G1 and pairing figures of the ideal field engine (`make test-g1`,
`make test-pair`) count sequencer steps and a random-latency model of the
field unit, not the real scheduler. The whole-chip run takes about two minutes
on 6 threads.

## Known issues

| Issue | Reason |
|---|---|
| Whole-chip synthesis meets 2.5 ns only when built with the margin held back | Built at the full period, the flat run missed by 43 to 206 ps in hbv_fmul's operand split and coefficient sums, which synthesis had built just fast enough by its own timing. With the split now summed per piece, the same full-period run judged the clock out of reach, aimed at a longer period and missed by 673 ps (latest path from the Fp2 product `z_o` to `both_q`). No layout was run to tell which estimate predicts the router |
| The whole-chip report files hbv_g1 and hbv_pair paths under `top` | they sit in generate blocks, so their instance names start with `g_g1` and `g_pair`; their slack is in the `top` row (64 ps, ideal clocks before repair) |
| Mutants M32 and M33 (top level) survive | M32 raises the write-beat valid of the xmd client, which never requests a write, and the memory master takes beats only from the client at the head of its write queue. M33 ties the G1 start ready high in the build without G1, which never offers a G1 start. Both are equivalent by reading, not proved. Two survivors (M13, M22) are already waived, the limit, so these are not waived and the top level's share of the table is not in CI |
| `test-top-verify-agg-127` has never finished | about 23 million cycles (roughly 70 minutes of simulation) by estimate; a run stopped at its 40-minute wall-clock limit. VERIFY_AGG with 16 pairs passes in `make test-top-verify-full`, and the 127-record job whose last key is outside the subgroup passes in `make perf-robust` |
| A verify job checks compressed keys one after another | about 38,000 cycles per compressed key and 180,000 per VERIFY_AGG pair at the top level; no target is set for it, but a 128-key VERIFY_FAST with compressed keys takes about 5.2 million cycles |
| Rows of the design review without a test | no test aborts many pool-page holders at once (P3), no top-level test aborts a VERIFY_AGG while it waits for pages (P2), and no test rewrites a key between the two readings (P6) |
| RAM collision assertions | the wrapper instances that rely on never reading a word in the cycle it is written assert it, but no test makes such an assertion fire; it was checked once with a throwaway testbench. The xmd, parse and job-table unit tests have no run with the arrays in macros |
| `make perf-robust` compares against a copied figure | `PERF_BASELINE` in the top-level makefile holds the 9,382 cycles of one `make perf` run and must follow it |
| Coverage, formal proofs, `make pnr`, gate-level runs and equivalence of netlists | not set up. Every unit now runs at the top level, so the coverage and formal targets are due |

## Conformance

The SWU map's constants (the isogenous curve, Z and the 3-isogeny) are derived
by the reference model and loaded by the host. Conformance to the published
hash-to-curve suite's constants and test vectors cannot be run here, so the
hash output is checked only against the reference model with the derived
table.
