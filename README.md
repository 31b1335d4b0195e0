# Hodder-BLS

Hodder-BLS is a BLS12-381 aggregate-signature verifier written in
SystemVerilog for an ASAP7 accelerator at about 400 MHz. It hashes messages to
G2 and to G1, checks keys and signatures, aggregates keys, runs a
multi-pairing and runs randomized batch verification with scalars from an
on-chip DRBG. Up to 16 jobs are in flight on one pipelined field unit, behind
an AXI4-Lite register port and an AXI4 memory port.

```
 AXI4-Lite --> hbv_csr <------------ hbv_jobs (job table, phases, commit) <--> hbv_drbg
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
| `rtl/` | RTL, one folder per unit, file lists `hbv_default.f`, `hbv_no_pairing.f`, `hbv_no_g1.f` and `hbv_layout.f` (four contexts) |
| `dv/` | unit testbenches (`dv/units/`), top-level testbench (`dv/tb/`), reference model (`dv/model/`), coverage (`dv/cov/`), formal proofs (`dv/formal/`), mutants and their proofs (`dv/mutants/`), test inputs (`dv/tests/`) |
| `doc/` | interface specification, architecture, design review |
| `syn/` | timing constraints, layout settings (`syn/pnr/`) |
| `sw/` | C register header, checked against the interface specification and the register block |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools in use, with their versions and the step each runs (Tools, in that folder) |

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `rtl/lint.vlt` and the Makefile with reasons |
| `make test` | every unit test and top-level test on fixed seeds with assertions on, each simulator run writing its own coverage file, the check of the C register header against the register map, `make sim4-hash` and `make sim4-drbg`; listed known failures run and are reported without failing the target |
| `make sim4-hash`, `make sim4-drbg` | the RTL of the default build in the four-state simulator from unknown state, through reset and one HASH_G2, and the DRBG unit testbench there with its forced self-test failure and resets, every assertion on (part of `make test`, no coverage file) |
| `make elab` | the synthesis tool reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | merges the coverage files of the last `make test` and reports lines, branches and cover points (no simulation of its own) |
| `make formal` | the proofs of `dv/formal` and the same properties as concurrent SVA in simulator runs |
| `make formal-deep` | the proofs too long for CI (`sched.deep`, `sched.reach`, `jobs.commit`), outside `make formal` |
| `make mutants` | all 52 mutant rows (deliberate faults, each applied to a copy of the tree), with the equivalence proofs of the surviving mutants beside them |
| `make mutant-proofs` | the equivalence proofs of the surviving mutants alone |
| `make synth`, `make synth-<unit>` | synthesis of the whole default build, or of one unit, at the ASAP7 slow corner, 2.5 ns, with its report |
| `make pnr` | layout of hbv_fmul alone and of the four-context build around it, each from the proved unit netlists of `make eqv` joined into one, with the report of each |
| `make pnr-fmul`, `make pnr-top`, `make pnr-report` | the layout of hbv_fmul alone, the layout of the top (which needs hbv_fmul's abstract), and the report of both layouts as they stand |
| `make gl-reset-default`, `make gl-hash-default`, `make gl-hash-g1-default` | the synthesized default-build netlist of `make synth` leaving reset from unknown state, one HASH_G2 on it and one HASH_G1 of 32 bytes on it. Each run passes only when the simulator ends without error and the log holds its test's closing line |
| `make gl-reset`, `make gl-hash`, `make gl-hash-g1` | the same three runs on the four-context netlists stitched for layout, with the same closing-line check |
| `make eqv`, `make eqv-routed` | equivalence with the RTL of the units of the two layout builds, synthesized as layout takes them; then, for each build, the unit proofs, the joined netlist and the routed netlist against it, one chain (`make eqv-routed-fmul`, `make eqv-routed-top` for one build) |
| `make eqv-fmul`, `make eqv-top` | the unit proofs of one layout build |
| `make perf` | 256 HASH_G2 jobs, 16 in flight, memory ready half of the time |
| `make perf-g1` | one HASH_G1 on an idle engine, then 256 HASH_G1 jobs of 32 bytes with a 43-byte DST, 16 in flight, memory ready half of the time |
| `make perf-robust` | the 256 good jobs alone, then with a malformed job after every good one, in one run. The good jobs alone are also measured by the performance counters, as `make perf` measures its jobs |
| `make figure-verify-fast` | VERIFY_FAST with 64 AFFINE_TRUSTED keys on an idle engine |
| `make perf-batch`, `make perf-batch-parts` | 16 VERIFY_BATCH jobs of 8 records in flight against the same 128 signatures as VERIFY_AGG jobs of one record, then the batches with a malformed batch job after each good one, in one run or (`-parts`) as three runs side by side and a comparison of their figures |
| `make figure-batch-rejections`, `make figure-scalar-latency` | NOT_ON_CURVE and the flag, range and length rejections of the 127th record of compressed batches, idle and busy; the time from a scalar request to its scalar |
| `make test-top-batch-127`, `make test-top-batch-127-invalid` | one VERIFY_BATCH of 127 records with compressed keys, OK and INVALID |
| `make test-top-verify-full`, `make test-top-mix-full` | the whole verify batch and the whole random mix |
| `make test-top-verify-agg-127`, `make test-top-verify-agg-127-invalid` | one VERIFY_AGG of 127 records, every record signed or one message changed, on an `-O2` binary |
| `make test-top-no-g1`, `make test-top-layout-hash`, `make test-top-layout-verify-fast` | the build without G1, and the register, HASH_G2 and HASH_G1 tests and the VERIFY_FAST figure in the four-context build |
| `make test-top-abort-agg-wait`, `make test-jobs-macros`, `make test-sched-old-read`, `make known-slow` | the other runs outside CI, listed under CI time |
| `make test-top-curve-long` | NOT_ON_CURVE of every signature, compressed key and trusted key at the first, middle and last place of full-length lists (128 keys, 127 records), idle, busy and with the next beat held, in the default build and the build without G1 |
| `make test-top-spec-<group>` | one group of `make test-top-spec` alone, as a group listed as a known failure runs |

`make perf`, `make perf-g1`, `make perf-robust`, `make figure-verify-fast`,
`make perf-batch`, `make figure-batch-rejections` and `make
figure-scalar-latency` fail when a figure misses its target under Measured
results.

Python 3.11 with the `cryptography` and `galois` packages runs the reference
model. `.ci/run` installs what is missing (ccache among the apt packages).
Every simulator build is instrumented for coverage unless `COVERAGE=0` is given.
The top-level testbench flushes its output every 10,000 cycles and prints the
cycle and the completions seen every million cycles, so that the log of a long
run grows while it runs.

## Features

Built, and tested at unit level and at the top level in the default build:
- HASH_G2, HASH_G1, CHECK_G1, CHECK_G2, VERIFY_FAST (1 to 128 keys, either
  key format), VERIFY_AGG (1 to 127 pair records) and VERIFY_BATCH (1 to 127
  records), with every status of the specification reached at the top level
  through each command that can give it (`make coverage` lists the pairs);
- hash to G1 for the minimal-signature variant, with the G1 part of the
  constant table and the infinity encoding of a hash result at infinity;
- randomized batch verification with 64-bit scalars from an on-chip Hash_DRBG
  over SHA-256 (hbv_drbg), with its registers, refusal rules, known-answer
  test at every INSTANTIATE, reseed interval and status NO_SEED;
- the field unit with its multiply, linear and Legendre lanes, the operand
  store, and the scheduler with its in-flight result table and two lane
  arbiters;
- four microcode units (hbv_map, hbv_g2, hbv_g1, hbv_pair) on one
  microsequencer core, each program a table of 1,024 words filled at
  elaboration from its hand-written listing;
- the pair-pool page allocator (16 pages of 8 pair slots) and the ownership
  check of pool STOREs;
- the register slave, the memory master, the job table with its phases and
  commit order, the parser and expand_message_xmd over SHA-256;
- the default build, the builds without pairing and without G1 (the interface
  specification, Status, gives the commands of each) and the four-context
  layout build;
- port properties at the top (no transfer in reset, outputs held until taken,
  the interrupt only with a pending enabled cause);
- the reference model with the derived constant tables of both hashes (the G1
  table from a kernel of order 11 by Vélu's formulas), the multi-pairing,
  Hash_DRBG, the G1 checks and the rule for a key or signature rewritten
  between its readings.

The architecture document describes how each part works.

## Measured results

Figures are from the simulator on this machine unless marked as synthesis or
layout, and each was measured on fixed seeds by the target named beside it.
The table below was measured on the current RTL, which is release 1.1 with
batch verification and the mends listed under Release. The throughput figures
of `make perf`, `make perf-g1`, `make perf-robust` and `make perf-batch-parts`,
and `make test-top-verify-rejections` and `make figure-verify-fast`, were run
on tree 5faa3da, whose RTL differs from the current one only in the job table's
busy output, which the table refusals read and none of these runs uses.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Scalar with no other request waiting and no command running, request to scalar | 785 cycles | at most 2,000 | `make figure-scalar-latency`, `make test-drbg` |
| Scalars back to back, INSTANTIATE with its known-answer test, RESEED | 784 cycles each, 2,331, 2,070 | none | `make test-drbg` |
| Legendre symbols: 128, 256 | 7,252 and 14,501 cycles (eight engines) | 256 within 30,000 | `make test-fmul` |
| Parser rejection of a bad flag, range or length byte of every encoding and record, the read held for 2,000 cycles after the beat that carries the byte: that beat to the parser's failure report | at most 5 cycles, seeds 1 to 8 | 1,000 from the offending byte | `make test-parse` |
| BAD_LENGTH and INVALID of a descriptor, decided from the first 16 bytes of its ring entry: the second beat held 2,000 cycles (HASH_G2, HASH_G1, VERIFY_FAST with one compressed key, msg_len 4,097, 4,352 and 65,535, and VERIFY_FAST with one trusted key and with 128 keys of each format, msg_len 4,352), and entries behind a descriptor that waits for a context held by sixteen HASH_G2; first beat of the entry to the completion's AWVALID | 9 to 15 cycles; 173 (186 without G1) behind a full completion ring, most of it the queued completion writes ahead | 1,000 | `make test-top-stall-desc` |
| The same faults at the top level in CHECK_G1, CHECK_G2, VERIFY_FAST, VERIFY_AGG and VERIFY_BATCH, the beat after the deciding byte held for 2,000 cycles (63 placements in the default build, 30 without pairing): deciding byte's beat to the completion's AWVALID | at most 25 cycles | 1,000 | `make test-top-stall-reject` |
| Every kind of deciding flag, range and length byte at the first, middle and last byte of its beat and on each side of a 4 KiB boundary, in CHECK_G1, CHECK_G2 and the keys, signatures and record lengths of the verify commands at their first, middle and last record (446 placements in the default build, 145 without G1, and the 118 of CHECK_G1 and CHECK_G2 alone without pairing), the beat after the deciding byte held for 2,000 cycles: deciding byte's beat to the completion's AWVALID | at most 24 cycles (17 without G1, 17 without pairing) | 1,000 | `make test-top-stall-probe` |
| Both stall sweeps on seeds 2 to 5, which change the memory's ready pattern and the initial state but not the placements: worst of each seed from 2 to 5 | probes 25, 26, 29, 26 cycles in the default build, 16, 22, 19, 18 without G1, 18, 17, 20, 19 without pairing; rejections 32, 27, 28, 25 in the default build, 16, 19, 15, 16 without pairing | 1,000 | `make test-top-stall-seeds` |
| The same beside 12 HASH_G2 jobs, faults at the last of 8 records (172 probes, 3 of them during a result write) | at most 21 cycles, 19 during a result write | 1,000 | `make test-top-stall-busy` |
| Flag, range and length faults of CHECK_G1, CHECK_G2 and record 0 of two-record VERIFY_AGG and VERIFY_BATCH jobs, the deciding beat let go at offsets across the completion write of another job (78 placements) and the results of a HASH_G1 (9) and a HASH_G2 split at a 4 KiB boundary (15), before AWVALID, during the data beats and with the write response held for 400 cycles: deciding beat to the completion's AWVALID, less the cycles in which another write burst owes data, four bursts are open or the completion ahead awaits its response | at most 13 cycles in all 102 placements. Before the wait is taken off, at most 17 cycles at a result write and 11 with a result's response held, and 397 with the response of the completion ahead held | 1,000 | `make test-top-stall-write` |
| NOT_ON_CURVE of a trusted key in record 0, a middle record and record 126 of a 127-record VERIFY_AGG behind 12 HASH_G2, build without G1: last byte of the key to the completion write | 282, 985 and 987 cycles; 958 for record 126 in the default build | 60,000 | `make test-top-no-g1-curve` |
| NOT_ON_CURVE of a signature, a compressed key or a trusted key, in every command and build that takes it, on an idle engine, behind 12 HASH_G2 and with the beat after the encoding held for 62,000 cycles: lists of three with the fault at each record and 127-record batches at the last record (default 93 runs, 15 without pairing, 18 without G1), last byte of the encoding to the completion's AWVALID | worst of each kind, default build: CHECK_G1 657, CHECK_G2 693, signature in VERIFY_FAST 691, VERIFY_AGG 668, VERIFY_BATCH 1,955, compressed key in VERIFY_FAST 995, VERIFY_AGG 979, VERIFY_BATCH 1,746, trusted key in VERIFY_FAST 581, VERIFY_AGG 496, VERIFY_BATCH 585 cycles; without pairing CHECK_G1 632, CHECK_G2 664; without G1 CHECK_G2 733, VERIFY_AGG signature 678, trusted key 566 | 60,000 | `make test-top-curve` |
| The same at full length, the fault first, in the middle and last of 128 keys or 127 records (default 69 runs, 12 without G1) | worst of each kind, default build: signature in VERIFY_FAST 642, VERIFY_AGG 742, VERIFY_BATCH 1,538, compressed key in VERIFY_FAST 2,688, VERIFY_AGG 2,003, VERIFY_BATCH 2,313, trusted key in VERIFY_FAST 1,258, VERIFY_AGG 1,147, VERIFY_BATCH 1,036 cycles, each behind 12 HASH_G2; without G1 VERIFY_AGG signature 655, trusted key 950 | 60,000 | `make test-top-curve-long` |
| NOT_ON_CURVE of the last compressed key of a 127-record VERIFY_BATCH, last byte of the key to the completion write; flag, range and length faults of its records | 1,496 idle, 2,040 behind running jobs, 1,720 for the second of two batches; 11 to 14 cycles for the other faults (one run, seed 1) | 60,000; 1,000 | `make figure-batch-rejections` |
| Trusted-key screen on the G2 unit (build without G1), ideal field engine | 127 keys in 8,933 cycles, about 70 a key | none | `make test-g2` |
| 256 HASH_G2 of 32 bytes, 16 in flight, memory ready 50% random: multiplier issue slots used, cycles per completion, linear-lane slots used | 83.7%, 9,378 (2,400,799 cycles for the 256), 41.9% | at least 80%, at most 14,000 | `make perf` |
| Whole default build, synthesis, built with 150 ps held back, slack against 2.5 ns | 840,019 cells, 150,185 registers, 183,884.4 um², 222 fakeregfile_128x64 macros, slack 156 ps | 2.5 ns | `make synth` |
| Units alone, synthesis, slack at 2.5 ns with 150 ps held back | csr 254, dma 199, drbg 157, fmul 188, g1 186, g2 277, jobs 218, map 269, orf 178, pair 231, pair_pages 264, parse 160, sched 178, xmd 166 ps (csr and jobs with the descriptor head checks; dma, g2 and parse after the earlier mends; the others on the tree before them) | at least 150 ps | `make synth-<unit>` |
| hbv_fmul laid out alone (eight Jacobi engines, pins of each bus on the edge facing its partner): cells, area, utilisation; WC and BC setup / hold after detailed routing and extraction, router DRC, unrouted nets | 765,301 cells without fill, 102,416.0 um², 50.6%; WC +115.40 / +41.10 ps, BC +938.47 / +5.47 ps, 0 DRC, 0 unrouted | no negative slack, 0, 0 | `make pnr-fmul` |
| hbv_top at four contexts with hbv_drbg, hbv_fmul as a macro, die 770 by 678 um: cells, area, utilisation; WC and BC setup / hold after detailed routing and extraction, router DRC, unrouted nets | 579,572 cells without fill and 157 macros, 313,818.0 um², 60.8%; WC +66.08 / +59.92 ps, BC +814.39 / +6.28 ps, 0 DRC, 0 unrouted. The worst WC setup path ends in `u_xmd`, the worst port at `s_axil_wready` (+406.07 ps). The floorplan centres the operand store on hbv_fmul's pins and places the ports at least 0.5 um apart, and placement fills the core to a density of 0.45 | no negative slack, 0, 0 | `make pnr-top` |
| Equivalence of the units of both layout builds (19 jobs, hbv_drbg among them), then the routed netlists against the joined netlists | 19 of 19 unit jobs, 21 of 21 in `make eqv-routed`: routed hbv_fmul 72,333 registers paired and 4,166 unpaired, routed hbv_top 57,286 paired and 745 unpaired, each unpaired register read only by cells that layout removed | every job proved | `make eqv`, `make eqv-routed` |
| Gate-level runs: reset from unknown state, one HASH_G2, one HASH_G1, on the stitched four-context netlists and on the default netlist of `make synth` | all six pass; HASH_G2 73,434 cycles, HASH_G1 34,720 cycles, every control output known after reset | pass | `make gl-reset`, `make gl-hash`, `make gl-hash-g1`, `make gl-reset-default`, `make gl-hash-default`, `make gl-hash-g1-default` |
| Mutants | 52 rows: 44 killed, 7 proved equivalent, 1 waived (M51) | every row killed, proved or waived (at most two) | `make mutants` |
| Line / branch coverage of `rtl/` over the runs of `make test` | 2,072 of 2,073 lines, 1,399 of 1,399 branches; 34 cover points listed with their reason, every other point hit | at least 90% / 90% | `make coverage` |
| [r]pk with affine conversion, multiplier slots, on the ideal field engine | 1,009 (r = 2^63) to 1,412 (2^64 − 1) | none (about 1,450 budgeted) | `make test-g1` |
| [r]σ into the sum, multiplier slots, on the ideal field engine | 1,458 (r = 2^63) to 2,574 (2^64 − 1), about 2,295 for a random scalar | none (about 2,500 budgeted) | `make test-g2` |
| Signature check of a record (decompression, subgroup check, STORE), multiplier slots | 3,484 | none (about 3,300 budgeted, design review, Review of batch verification) | `make test-g2` |
| 256 HASH_G1 of 32 bytes with a 43-byte DST, 16 in flight, memory ready 50% random: cycles per completion; multiplier / linear-lane issue slots used | 2,947 (754,504 cycles for the 256); 79.6% / 28.1% | at most 3,500; none | `make perf-g1` |
| VERIFY_FAST with 64 AFFINE_TRUSTED keys, idle engine, doorbell to completion write | 273,645 cycles (the four-context build not run again) | at most 300,000 | `make figure-verify-fast` |
| Good-job throughput with half the jobs malformed: cycles per good completion for 256 good jobs alone, then with a malformed job after each good one. The malformed jobs take every command and error status, among them a VERIFY_AGG of 127 records whose last key lies outside the subgroup, and ten descriptors that end INVALID at admission | 9,382 alone, 10,204 with the malformed jobs, 8.1% lower | at most 10% lower | `make perf-robust` |
| BAD_FLAGS, X_OUT_OF_RANGE of a signature or key, BAD_LENGTH of a message or record, in both verify commands, idle; NOT_ON_CURVE there | 10 to 14 cycles; 566 to 2,343 | 1,000; 60,000 | `make test-top-verify-rejections` |
| 16 VERIFY_BATCH of 8 records in flight, memory ready 50% random: cycles per verified signature, multiplier issue slots used | 27,711 (3,547,044 cycles for the 128), 83.7% | at most 30,000; none | `make perf-batch-parts` |
| Same run against the same 128 signatures as VERIFY_AGG jobs of one record, 16 in flight: VERIFY_BATCH cycles per signature as a share of VERIFY_AGG's | 59.8% (VERIFY_AGG 46,325 cycles per signature, multiplier 78.8%) | at most 75% | `make perf-batch-parts` |
| Same run with a malformed batch after each good one: good-signature throughput | 9.3% lower (27,710 cycles per good signature alone, 30,563 with the malformed batches) | at most 10% lower | `make perf-batch-parts` |

Figures on the ideal field engine (`make test-map`, `make test-g1`, `make
test-g2`, `make test-pair`) count sequencer steps against a random-latency
model of the field unit, not the real scheduler. The gate-level runs see
another ready pattern of the memory model than the RTL simulation does, so
their cycle counts differ from those of the RTL runs by one to eighteen cycles.

### Figures not measured again since release 1.1

The runs below have not been repeated on the current RTL. Their figures are
those of the release 1.1 tree fa7d24f, so each target here is shown met for
that tree only.

| Figure | Release 1.1 | Target | Measured by |
|---|---|---|---|
| One HASH_G1 of 32 bytes with a 43-byte DST, idle engine, doorbell to completion | 34,702 cycles (34,704 in `make perf-g1`), the same in the four-context build | at most 50,000 | `make test-top-hash-g1`, `make perf-g1`, `make test-top-layout-hash` |
| One HASH_G1 of 4,096 bytes with a 43-byte DST, idle engine | 51,086 cycles, bound by SHA-256 (73 blocks on one stream), the same in the four-context build | none (the budgets are for 32-byte messages) | `make test-top-hash-g1`, `make test-top-layout-hash` |
| VERIFY_AGG of 127 records plus the signature, every pool page granted | both jobs end with the model's status (OK, and INVALID for the one changed message; the log gives the pass count, not the status), 51 ms of simulated time each (about 20.4 million cycles with bring-up), 4,943 and 5,174 s of CPU at -O2 with coverage on, run side by side | none | `make test-top-verify-agg-127`, `make test-top-verify-agg-127-invalid` |
| One HASH_G2 of 32 bytes, idle, doorbell to completion | 73,435 cycles, the same in the four-context build | none | `make test-top-hash`, `make test-top-layout-hash` |
| 16 HASH_G2 of 32 bytes in flight, idle engine, doorbell to the last completion | 178,965 cycles | none | `make test-top-hash` |
| 2-pair Miller loop / final exponentiation, sequencer steps × 3 (one context advances every third cycle) | 33,885 / 42,345 cycles | about 35,000 / 45,000 (architecture, Phases) | `make test-pair` |
| 128-pair Miller loop, sequencer steps per bit | 8,435 | none | `make test-pair` |
| G1 routines on the ideal field engine: screen of 128 trusted keys, decompression, subgroup check, aggregate of 128 trusted keys | 9,099 / 2,459 / 13,220 / 36,458 cycles | none | `make test-g1` |
| G1 map routine on the ideal field engine, 32-byte message: macro-operations, products, dependent products | 1,399, 1,260, 513 | none | `make test-map` |
| G1 hash output routine on the ideal field engine: products | 1,086 (594 for the sum and cofactor clearing, about 460 for the inversion and output) | none | `make test-g1` |
| Product to dependent product | 25 cycles (Fp), 27 (Fp2 multiply) | 28 cycles plus the two transport registers on that path (30) | `make test-sched` |
| Both layouts in one run on 4 threads: time, peak memory | 37 min 9 s (hbv_fmul 25 min 7 s, hbv_top 12 min), 8.68 GB | none | `make pnr` |
| Abort of a page holder with pool STOREs in transport, another job waiting for the page, the flush stepped across the STORE burst | pass on seeds 1 to 5, each outcome of a STORE in transport seen at two offsets of the flush at least. Seed 3 needed the third round, the others two. 2,956 to 3,645 checks and 245 to 376 s of CPU a seed | no pool write in a page its writer does not hold | `make test-top-abort-transport` (SEED=1 to 5) |
| Build without G1, its top-level test | pass, 11,836 checks | pass | `make test-top-no-g1` |
| Formal: proofs and simulator runs of the same properties | 18 proof tasks and 11 simulator runs pass | every proof passes | `make formal` |

The phase of `make perf-robust` with the malformed jobs runs to 6,382,442
cycles, and its log shows 767 of the 768 completions for about 3.8 million
cycles before the last one. The run passes with every completion checked, so
this is a long job and not a hang. The log does not name the job still in
flight. By the case list it is the malformed VERIFY_AGG of 127 records whose
last key lies outside the subgroup, which checks its compressed keys one after
another (Known issues) before it ends NOT_IN_SUBGROUP.

## Coverage, formal checks and mutants

Every simulator build of `make test` is instrumented for line, branch and user
coverage, so its runs are the coverage runs. Each run writes its own file under
`build/cov/runs/<test>/`, and `make coverage` merges them without simulating
again. It fails below 90% of the lines or branches of `rtl/`, when a test wrote
fewer coverage files than it runs, on a file it cannot read, and on a cover
point that no run hit and that is not listed. Exclusions and listed points are
in `dv/cov/exclusions.txt`, each with its reason; one that matches nothing, or
that a test reaches, also fails the target. The cover points are cover
properties bound into the RTL from `dv/cov/`, and every microcode word is a
bin of its table's covergroup, sampled at the unit's program counter. A cover
property costs the simulator time on every cycle, so the thousands of words are
bins rather than properties.

`make formal` runs the SymbiYosys proofs of `dv/formal` at small sizes and the
same properties as concurrent SVA, bound into the unit testbenches and run in
the simulator. Where a limit of the product lies beyond the reach of a proof,
the unit takes it as a parameter that defaults to the product's value and the
proof sets it small. `make formal-deep` runs the three proofs that are too
long for CI. Formal checks, in `dv/formal`, gives each proof's size, depth and
time and says which proofs are full, and Known issues give their limits.

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the
tree and runs the row's test, while the equivalence proofs of the surviving
mutants run beside the rows. A survivor passes only if its row says it is
proved equivalent or waived, and the target fails when a proof fails. Rows can
be run alone by naming them in `MUTANT_ROWS` (for example `make mutants
MUTANT_ROWS="M17 M32"`). Only the proofs of the chosen rows then run, and a
name that is not a row of the table stops the target before anything is built.

## CI time

`.ci/run` on a clean clone with an empty HOME runs the six targets, prints the
time of each and one `N passed, N failed` line. The proofs and simulator runs
of `make formal` are made by the same make as `make test`, so the time printed
for `make test` includes them, and `make formal` then only reports. It must
pass well inside 120 minutes on two cores, and we aim at half an hour on the
eight cores of this machine.

Runs on a clean clone with an empty HOME:

| Run | Time per check | Result |
|---|---|---|
| Eight cores, alone on the machine (tree fdf34a2) | lint 40 s, test 2,409 s, elab 5 s, coverage 8 s, formal 0 s, mutants 1,169 s | "6 passed, 0 failed" in 60 min 34 s, 402 min of CPU (user and system) |
| Eight cores, alone on the machine (tree 3c4acc0, before the descriptor head checks and their tests) | lint 36 s, test 1,329 s, elab 3 s, coverage 5 s, formal 0 s, mutants 525 s | "6 passed, 0 failed" in 31 min 40 s, 233 min of CPU |
| Two cores (taskset, cores 0 and 1), the other six cores loaded (tree 85ce47a) | lint 53 s, test 5,533 s, elab 3 s, coverage 5 s, formal 0 s, mutants 2,006 s | "6 passed, 0 failed" in 126 min 51 s, 250 min of CPU |

The run of tree fdf34a2 was made on a slower machine than the two below it
(`make test-top-ring-random` took 98 s of CPU there, alone on an idle machine,
against 62 s on the other). A two-core run of tree ae143c8 on that machine,
with the other six cores loaded, was stopped after 2 h 8 min still in `make
test`. The top-level runs are CPU-bound, so two cores need about half the CPU
time of an eight-core run, about 200 minutes on that machine. The two-core
time is over the limit (Known issues).

`make test` starts the longest top-level runs first (`LONG_TESTS` in the
Makefile), and the formal runs take the job slots that the tests leave idle.
Testbenches whose runs take minutes are compiled at -O1 (`SIM_CXX_FAST`), and
the others without optimization. `make mutants` starts its rows longest first,
each top-level row on half the job slots, or one on two or three cores
(`MUTANT_TOP_JOBS`), beside the equivalence proofs of the surviving rows. Most
rows find their objects in the cache that `make test` filled.

Seven top-level tests run part of their cases in CI, and their full forms are
targets of their own. The table gives these and the other targets outside CI.

| Target outside CI | What it adds to the form in CI |
|---|---|
| `make test-top-verify-full` | the two longest jobs of the verify batch, VERIFY_FAST with 128 compressed keys and VERIFY_AGG of 16 pairs, which `make test-top-verify` leaves out |
| `make test-top-mix-full` | every one of the 96 jobs of the mix list in each of the three rounds, where `make test-top-mix` runs nine (jobs r, r + 40 and r + 80 in round r) |
| `make test-top-batch-full` | the valid batches of 8 and 16 records, which `make test-top-batch` leaves out (638 s of CPU, 276 s for the short form) |
| `make test-top-abort-pool-full` | the third page holder and its waiting job, where `make test-top-abort-pool` runs the first two (271 s of CPU, 179 s for the short form) |
| `make test-top-verify-agg-127`, `make test-top-verify-agg-127-invalid` | VERIFY_AGG of 127 records on a binary of its own at -O2 |
| `make test-top-abort-agg-wait` | VERIFY_AGG jobs of two records, each holding the last free pool page in turn beside a blocker of 15 pages, four of them aborted at 10 to 90% of the span from the end of their hashing to their timed completion while the next one waits for that page (1,476,713 cycles, 551 and 594 s of CPU in two runs on a loaded machine) |
| `make test-top-no-g1` | the whole test of the build without G1, which CI runs only on the copy of mutant row M33 |
| `make test-top-restart-full` | the whole RESTART sweep (14 cycles before to 8 after each error response, and RESTART of running queues with jobs in flight) in the builds without G1 and without pairing, where `make test-top-restart` runs offsets −3 to +2 there and the whole sweep in the default build only. It passed on the current RTL (62,700 checks in each build, about 350 s of CPU for the two) |
| `make test-top-stall-desc-no-g1-full` | the descriptors behind sixteen HASH_G2 jobs and all 29 fetch-error placements in the build without G1, which `make test-top-stall-desc` leaves out there. It passed on the current RTL (19,352 checks, 263,117 cycles, about 600 s of CPU) |
| `make test-top-ring-random-long` | 60 random batches where `make test-top-ring-random` runs 16, with valid HASH_G2 and HASH_G1 jobs among them, on seeds 1 to 4. It passed on the current RTL (116,808 to 161,288 checks and 2.5 to 3.1 million cycles a seed, 940 to 1,410 s of CPU a seed on a loaded machine), with INVALID and BAD_LENGTH at most 475 cycles from the entry's first beat to the completion, less the cycles in which the completion ring was full or its queue stopped |
| `make test-top-drain-ports-wide` | DRAIN from 12 cycles before to 6 cycles after each burst of `make test-top-drain-ports`, with every result write and its 4 KiB split in all three builds and the later readings of keys and records in the verify commands. It passed on the current RTL in all three builds (221,404, 87,834 and 110,993 checks, about 9,300 s of CPU on a loaded machine) |
| `make test-top-stall-seeds` | `make test-top-stall-probe` and `make test-top-stall-reject` on seeds 2 to 5 in every build that takes them (about 540 s of CPU for the four seeds, `make test-top-stall-seed-<n>` for one) |
| `make test-top-stall-write` | flag, range and length faults of CHECK_G1, CHECK_G2 and VERIFY_AGG and VERIFY_BATCH records, each deciding beat let go at offsets across a completion write of another job and the results of a HASH_G1 and a split HASH_G2, some with the write response held (102 placements, 343 s of CPU) |
| `make test-top-layout-hash`, `make test-top-layout-verify-fast` | the four-context build |
| `make perf`, `make perf-g1`, `make perf-robust`, `make figure-verify-fast` | the throughput and latency figures |
| `make test-jobs-macros`, `make test-sched-old-read`, `make known-slow` | the job table with macros, the scheduler built for an operand store that returns the old word, and known failures that run too long for CI (none at present) |

The merged coverage of the runs of `make test` on tree 85ce47a, with the
short forms of the batch and pool-abort tests in place of their full runs, hits
the same 10,753 of 11,424 points, and no point of those runs was hit by `make
test-top-mix` alone. The short and full forms of the verify test were not
compared. The mix list's
nine jobs take each of the five commands and an undefined opcode: HASH_G2 with
a bus error, CHECK_G1 OK, CHECK_G2 OK and BAD_FLAGS, VERIFY_FAST INVALID
twice, and VERIFY_AGG OK and INVALID.

## Known issues

| Issue | Reason |
|---|---|
| Sign-off of the layouts uses one RC model for both corners | the platform's extraction rules hold a single model, so the BC hold figures of `make pnr` are not checked on minimum capacitance. Timing is not repaired after detailed routing, as the flow has no such step. Both layouts met without it. The top keeps 40 ps of hold in hand through the clock tree's repair, and its BC hold figures after routing rest on that single RC model |
| The routed chains compare hbv_fmul and the golden of its wrapper as stand-ins | the routed hbv_top's job compares hbv_fmul at the pins of its abstract's Liberty model. The inside of hbv_fmul is proved by its own chain, not in the same job, and the timing of the model is part of neither proof. The golden of hbv_fmul's wrapper (3 cells) is the synthesis tool's elaboration rather than the RTL, because the wrapper passes type parameters to its lanes, which a netlist cannot pass on to a black box |
| Synthesis for layout unit by unit makes hbv_fmul larger | each Karatsuba product is built for free inputs (the halves of `u_m` and `u_mp` that their constant input leaves unused are not trimmed) and no logic is shared across the lanes. On release 1.1 the joined netlist of `make eqv` had 625,068 cells and 73,403 registers against 431,482 and 64,844 of one flat synthesis, and the layout of `make pnr` removed 36,467 unread instances |
| Synthesis meets 2.5 ns only with 150 ps of the period held back | at the full period synthesis judged 2.5 ns out of reach for hbv_fmul alone and built for a longer period, which layout could not repair. The whole chip, the units and the layout netlists are therefore built with the margin held back. Synthesis reads the layout's constraint file with the margin added (`syn/pnr/synth_margin.sdc`) |
| The whole-chip report files hbv_g1 and hbv_pair paths under `top` | they sit in generate blocks, so their instance names start with `g_g1` and `g_pair`. Their slack is in the `top` row |
| Formal depths and sizes | the memory master's outstanding limits are proved at 2 reads and 2 writes, not at the product's 8 and 4, and its routing of read data and write responses is bounded at 11 cycles. The scheduler's progress bound (26 and 27 cycles in the proofs) is beyond every proof depth, and its operand proofs are bounded, without induction. `make formal` reaches reads of linear results and Legendre operands in flight at a linear lane of 2 and a multiply lane of 8 cycles (first linear read checked at step 12 of 13). `make formal-deep` reaches reads of multiply results in flight on one register only (`sched.deep`, 20 cycles, first forward read issued at step 16 and checked at step 19). On two registers a run by hand passed step 16 and was stopped on step 17. A multiply lane shorter than the linear lane + 5 cycles (7 at a linear lane of 2) cannot be built, because the bank reservation window then reaches past the multiply write-back table. An elaboration check of the scheduler names that limit and stops such a build (seen at a multiply lane of 6 with a linear lane of 2, and on the default build with a multiply lane of 8). The lane arbiter's aging bound is proved at 16 requesters or at age limit 8, not both, and the proved bound (age limit + requesters − 1 passes) is not tight: a 20-cycle run at 4 requesters and age limit 3 found no case reaching one less. The job table's proof is a full proof of the default build at 2 contexts and 8 ring indices, under a host that reuses a ring index only after its completion, not at sixteen contexts, the 256-entry ring or the builds without G1 or pairing. At the product's sizes these are checked by the simulator runs only (Formal checks, Limits) |
| A verify job checks compressed keys one after another | about 38,000 cycles per compressed key and 180,000 per VERIFY_AGG pair at the top level (`make test-top-verify-full`); no target is set for it, but a 128-key VERIFY_FAST with compressed keys takes about 5.2 million cycles |
| A completion waits for the response of the completion ahead of it | in `make test-top-stall-write` a rejection's completion was offered 397 cycles after its deciding beat while the memory held the response of the completion ahead for 400 cycles. The test allows that wait, because the ring is written at CQ_TAIL, which moves only after each response, so a memory that holds a completion response for over 1,000 cycles delays the completions behind it past the 1,000 cycles of the flag, range and length rule. No target covers that wait |
| The job-table unit test has no run with its arrays in macros | none of its arrays is above 4,096 bits in that test's configuration, so such a run would be the run in flops. `make test-jobs-macros` exists outside `make test` |
| Microcode tables and the simulator's constant evaluation | Verilator 5.052 gives stale words when a helper function of a constant function assigns to its own argument, so the helpers of the sequencer package change a copy. Each unit compares its whole table with run-time calls of its listing at time zero (`a_table_word`) |
| Top-level tests that infer what the ports cannot show | the context-reuse test infers the new job's context from the other 15 being busy; the stale-pair test relies on the message being read only in the hash phase; the pool test's two 16-page jobs end BUS_ERROR on their first message and their grants are inferred from that read; for a rewrite other than to infinity the test accepts the status of either reading, as the specification allows; the page holder abort test takes a holder's request from the second reading of its last key and its grant from its first message read, and knows that the waiting job's page was the holder's only because the holder held all 16; the pairing abort test places its aborts by the completion timed for the same position in an earlier round, which a later round misses by up to about 1,000 cycles, so it cannot name the cycle of a job's last STORE; the multi-pairing abort test takes the end of a link's hashing as its second message read plus the gap between its two message reads, so it cannot tell whether an abort fell in the Miller loop or the final exponentiation, and it knows that the waiting link took the aborted link's page only because the blocker held the other 15 |
| The transport abort test reaches its offsets by a prediction | `make test-top-abort-transport` aims each flush at a STORE burst predicted from the holder's earlier bursts, and fails unless each of the three outcomes of a STORE in transport is seen at two offsets of the flush at least. The burst comes up to 2 cycles before its prediction, and on seed 3 once 3 cycles after it, differently in each round, so the test runs a further round, up to three, while an outcome has been seen at fewer than two offsets. Each round costs about 470,000 cycles, because the aim holds to the cycle only while the holder runs beside the filler alone. The holder's page is taken from the grant the testbench records when the holder asks alone |
| Aborts that the top-level tests do not aim at | an abort in the cycle of a job's last STORE, which the ports cannot time (the pairing abort test lands within about 1,000 cycles of the commit). A VERIFY_AGG aborted in its multi-pairing while another job waits for its page is tested only outside `make test`, by `make test-top-abort-agg-wait` (CI time): a blocker of 114 records holds 15 pages, and links of two records take the 16th in turn, four of them aborted at 10 to 90% of the span from the end of their hashing to the completion timed on the first link. Each aborted link holds one page of two records, so holders of a full page or of several pages were not aborted this way |
| The scheduler's early busy clear is checked only by bounded proofs at short lanes | `sched.mul` and `sched.deep` check every operand read, Legendre operands included, with `ClearAhead` as the design sets it, and pass. The design review (Margin of the early busy clear) gives their depths and the runs on copies with the clear moved. The copy with `ClearAhead` + 1 was not proved as far as the first checked multiply read, and the proofs run with write-through only, so the figures without it rest on simulator runs |
| Limits of the transport timing checks | the younger-word check does not flag writes of the reading operation's own lane since its start, because the ports do not mark where an operation starts, so a younger operation on the same lane is caught only when issued after the reading slot. The counterexample of `sched.bmc` at a linear lane of 1 cycle on a copy with the former check was not written out, so its failing property is not named (design review, Review of the transport registers). The RAM wrapper's range assertions start after the first clock edge, because the transport registers that drive the ports hold random values until then |
| Ring index reuse is shown at two rewrite points | `make test-top-ring-reuse` posts a VERIFY_FAST, a VERIFY_AGG and a HASH_G2 at ring indices 0 to 2, takes the ring round with rejected fillers and writes new jobs at those indices twice while the first jobs run: about 4,100 cycles in, and at a fixed 300,000 cycles, about 16,000 and 43,000 cycles before the first VERIFY_FAST and VERIFY_AGG complete. The new verify jobs run through their hash and pairing (OK, INVALID and OK, then INVALID, OK and OK), and each has messages and signatures unlike those of the job it replaces, which the generator checks against the model: a job that ends OK would fail on its predecessor's message or signature. A job that ends INVALID is signed over its predecessor's message, so it shows a message taken from the wrong job but not a signature. The late rewrite point is a fixed cycle count and must be moved if the microcode's timing changes. A tag and an index reused together are run only by the ring reuse group of `make test-top-spec`, which aborts its long jobs, and two jobs with the same tag, ring index and expected status cannot be told apart by the checker, as by a host. The job table's proof and its unit testbench never reuse an index before its completion |
| Keys that sum to infinity are reached through the aggregate in three cases only | `fast_keys_sum_to_infinity` (k and r − k, compressed), `fast_keys_sum_to_infinity_affine` and `fast_three_keys_sum_to_infinity` sign the message with another secret, so the signature is a valid point of G2 and the job ends INFINITY on the aggregate key, in the model's cases and at the top level (`make test-top-verify`). The cases whose signature is the infinity encoding are `fast_opposite_keys_infinity_signature`, `fast_opposite_affine_keys_infinity_signature` and `fast_three_keys_infinity_signature`, and end INFINITY on the signature. The cases of the model's directed list are checked by the model only; their top-level counterparts run in `make test-top-verify` |
| Host-visible rules without a top-level test | the high-word latch of the 64-bit counters needs 2^32 cycles. The cycle of an admission cannot be seen at the ports, so an unlock and an admission in one cycle, and the DST commit's copy window, are checked only by `make test-top-admission-race`, which places the write at every cycle from 10 before to 10 after the descriptor's last beat. An opcode that a build lacks, ahead of BAD_DST, is run by `make test-top-no-g1`, which is outside `make test`. INVALID ahead of NO_CONSTANTS is checked by the job table's unit test only. PERF_CYCLES after reset is bounded from above only |
| Specification checks that assume what the specification leaves open | the admission and full-ring groups of `make test-top-spec`, `make test-top-rings` and the full-ring case of `make test-top-stall-desc` expect exactly two queued completions and one descriptor in admission while the completion ring is full (SQ_HEAD 19 entries ahead in the admission group), which the specification gives only as upper bounds. Reads of write-only registers are checked for their response only |
| An abort in the cycle a read error ends its job | the interface specification (Abort) gives the rule. A host cannot tell that an ABORT whose write response first became valid in the cycle the job ends was seen, because the job still ends with BUS_ERROR and the abort logs nothing. The aborts group of `make test-top-spec` checks only that its abort came after the failing beat, so an abort two cycles after it would fail there with a message about the missing log entry. It holds the failing read until the abort is in and aborts after the error beat, but no top-level test reaches the two cycles between, which only the job table's unit testbench does with its same-cycle collisions |
| Layout removes unread registers | each unit is synthesized alone, so it keeps logic for outputs that the block never reads, and the floorplan step removes it. The routed proofs list these registers unpaired (Measured results), each with its reason (read only by cells that layout removed), and fail if one of them is read by a kept cell or an output |
| The throughput figures of `make perf` and `make perf-robust` are of different jobs | `make perf` runs the 256 HASH_G2 jobs of its own case file, and `make perf-robust` the 256 good jobs of another. Both run with memory ready half of the time on the same seed |
| The build without G1 runs in CI only in part | `make test` runs that build in `make test-top-batch-absent`, `make test-top-no-g1-curve`, `make test-top-drain-idle`, `make test-top-drain-ports`, `make test-top-stall-probe`, `make test-top-curve`, `make test-top-stall-desc` (without the sixteen HASH_G2 behind which descriptors wait for a context, and with three of the fetch-error cases, whose full form is `make test-top-stall-desc-no-g1-full`) and `make test-top-restart` (offsets −3 to +2, whose full form is `make test-top-restart-full`), and `make test-jobs` runs its refusal of HASH_G1. Its full top-level test, `make test-top-no-g1`, is outside `make test`, and CI runs it only on the copy of mutant row M33, whose change is proved equivalent to the design. The refusal of HASH_G1 at the top level (INVALID, also with a bad DST and with 4,097 bytes) is a case of that test alone |
| A hash result at infinity is not reached at the top level | no message is known to hash to infinity, for either hash. The infinity encoding (0x40, then zeros) is checked in `make test-parse` for results of two and four words, with single zero words that must not count as infinity. u1 = −u0 is checked in two halves: `make test-map` checks that the map's two images are opposite points, and `make test-g1` that opposite images give two zero result words; no run takes one u pair through both units |
| HASH_G1 rules checked below the top level only | an `out_addr` that is not aligned to a beat is tried at unit level only, because the top-level checker counts whole beats, and so is an abort against a failing HASH_G1 result write. An abort of a HASH_G1 during its result write is not shown to come before the last write response. The abort phases of HASH_G1 are placed by a share of the timed run, and the cover points tell apart only the first two phase rows. A write to a locked table is tried at the top only at entry 70, and in the register block's unit test at entry 80, both in the G2 part, so no locked write to a G1 entry is tried, and a table whose entry 128 is left short is never tried. The BAD_LENGTH latency of HASH_G1 is not timed, BAD_DST with slot 8 is not tried, the message read errors are SLVERR only, and a reserved entry shows only through a wrong result |
| Release 1.2 is not named | the batch throughput targets were met by `make perf-batch-parts`, which runs the three parts of `make perf-batch` as separate runs on one seed (one run of the current RTL, on a loaded machine). The single run of `make perf-batch` was stopped in its third part (its first two parts gave the same batch figure and 59.5% against VERIFY_AGG), and `make test-top-batch-127` / `-invalid` were not run to the end (the OK case passed 12 million cycles with no failed check before it was stopped), so the 127-record batch is not shown to complete at the top level. The margin of the malformed-batch figure is small (9.3% against 10%). `make figure-batch-rejections` has been run once on the current RTL, on seed 1 (Measured results). The unit figure behind the NOT_ON_CURVE target is the 256 Legendre symbols of `make test-fmul`. The DRBG has assertions but no formal properties, the job table's proof admits no VERIFY_BATCH (its harness answers no scalar request), and the gate-level runs hold no VERIFY_BATCH |
| RESEED takes longer than estimated | it takes more than twice the 900 cycles first estimated (Measured results, `make test-drbg`), because each Hash_df output block of a reseed takes two compressions on the one round pipeline. No target is set for the DRBG commands, and the scalar latency target excludes a running command |
| The DRBG's known-answer test does not exercise C | the compared Hashgen block depends on V alone. The stream comparison of `make test-drbg` and the top-level scalar checker do exercise C |
| The DRBG tests run in the default build only | the four-context layout build has no scalar checker, so `make test-top-drbg-*` and the batch tests are not run there |
| Batch aborts aimed only in part | the top-level tests aim their aborts of a VERIFY_BATCH at its per-record rows (waiting for its scalar, during a generate, mid-ladder), and `make test-top-uninst-race` also aborts one in its signature pass. The cover points of an abort in its ten other phase rows are listed as unhit in the coverage exclusions |
| CI on two cores is over the 120-minute limit | `.ci/run` took 126 min 51 s on two cores of tree 85ce47a (CI time). The current tree needs 402 min of CPU on the eight cores of the slower machine, so about 200 minutes on two of them. Most of it is the top-level simulations and the cold builds of the top-level testbenches (the default testbench alone takes about 45 min of CPU to build). Not cut |
| Mutant M51 is waived | its fault changes the reset value of a DRBG flag that the idle state clears before any use (dv/mutants/known_survivors.txt); no proof was run |

## Release

Release 1.1 of the block is tree fa7d24f, and release 1.0 is tree 05db8d7.
Release 1.1 follows version 1.1 of the interface specification, and its
synthesis, both layouts, both equivalence chains and the gate-level runs pass.

The current tree adds randomized batch verification with hbv_drbg and follows
version 1.2 of the interface specification (BUILD reads VERSION_MAJOR 1 and
VERSION_MINOR 2). It also mends the memory master's BUS_IDLE, the DRBG's
UNINSTANTIATE against admission, the parser's rejection from a partial word,
the trusted-key screen of the build without G1, the timing of a
descriptor's INVALID and BAD_LENGTH (interface specification, Status) and a
RESTART in the cycle of an error response (interface specification, Error
log). Its RTL is that of tree 94657c3, on which synthesis, both layouts
(hbv_fmul's gave the figures of its earlier run), both equivalence chains and
the six gate-level runs pass. Release 1.2 is not named (Known issues). By our
reading of the Known issues, none of them is a data corruption or a hang.

## Conformance

The SWU maps' constants (for G2 the isogenous curve, Z and the 3-isogeny, for
G1 the isogenous curve, Z, c2 and the 11-isogeny) are derived by the reference
model and loaded by the host. Conformance to the published hash-to-curve
suites' constants and test vectors cannot be run here, for G1 as for G2, so
the hash outputs are checked only against the reference model with the
derived tables. Published Hash_DRBG test vectors cannot be run here either: the
DRBG is checked against the reference model's Hash_DRBG, which uses the
cryptography package's SHA-256 and is itself checked against a second
computation from the standard's formulas.
