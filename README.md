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
              |            |      hbv_map hbv_g2 hbv_g1 hbv_pair
              +--> hbv_xmd |            | macro-operations
                     |     v            v
                     +--> hbv_orf <-- hbv_sched --> hbv_fmul (multiply, linear, Legendre lanes)
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `hbv_default.f`, `hbv_no_pairing.f`, `hbv_no_g1.f` |
| `dv/` | unit testbenches (`dv/units/`), top-level testbench (`dv/tb/`), reference model (`dv/model/`), mutants (`dv/mutants/`), test inputs (`dv/tests/`) |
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
| `make test` | every unit test and top-level test on fixed seeds with assertions on |
| `make elab` | the synthesis tool reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the drawn mutants of each unit whose tests pass (deliberate test bugs, applied to copies) |
| `make synth-<unit>` | synthesis of one unit at the ASAP7 slow corner, 2.5 ns |

Python 3.11 with the `cryptography` and `galois` packages runs the reference
model. `.ci/run` installs what is missing.

## Features

Built and tested at unit level:
- the field unit with its multiply, linear and Legendre lanes;
- the operand store with the generated fixed constant table, the load buffer and
  the pair store, and the mapping of large arrays onto the platform's
  register-file macros;
- the scheduler with per-context queues, the in-flight result table and two
  lane arbiters with aging;
- the microsequencer core, the map microcode (hash_to_field, two SWU maps in
  lockstep, sqrt_ratio, 3-isogeny, point sum) and the G2 microcode (cofactor
  clearing, affine output, signature screen, decompression, subgroup check);
- the register slave, the memory master, the job table, the encoding checks
  with the result encoder, and expand_message_xmd over SHA-256;
- the reference model with the derived constant table.

Not built yet: hbv_g1 (key decompression, subgroup check, aggregation) and
hbv_pair (Miller loop, final exponentiation). Until they are, every build runs
as one without them, so CHECK_G1, VERIFY_FAST and VERIFY_AGG complete with
INVALID, and the BUILD register reports neither feature.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Field unit synthesis, ASAP7 slow corner, 2.5 ns | 428,877 cells, 63,696 registers, met with 16 ps to spare (layout estimate) | 2.5 ns | `make synth-fmul` |
| Scheduler synthesis, same corner | 70,559 cells, 12,099 registers, met with 3 ps to spare (layout estimate) | 2.5 ns | `make synth-sched` |
| 128 Legendre symbols | about 14,400 cycles | 30,000 cycles | `make test-fmul` |
| Product to dependent product | 25 cycles (Fp), 27 (Fp2 multiply) | 28 cycles | `make test-sched` |
| Rejection of a bad flag, range or length byte | at most 37 cycles after the byte | 1,000 cycles | `make test-parse` |
| HASH_G2 field operations | 7,853 products, 3,920 linear operations | about 7,620 and 3,530 (plan) | `make test-map` |
| One HASH_G2 of 32 bytes on an idle block, doorbell to completion | 73,395 cycles | none | `make test-top-hash` |
| 256 HASH_G2 of 32 bytes, 16 in flight, memory ready at 50% random: multiplier issue slots used | 83.9% | at least 80% | `make perf` |
| Same run: cycles per completion | 9,356 | at most 14,000 | `make perf` |
| Same run: linear-lane issue slots used | 41.9% | none | `make perf` |
| VERIFY_FAST with 64 trusted keys, doorbell to completion | not measured (not built) | at most 300,000 cycles | none yet |
| NOT_ON_CURVE rejection | not measured at the top level (the checks are not built) | 60,000 cycles | none yet |
| Good-job throughput with half the jobs malformed | not measured | at most 10% lower | none yet |

`make perf` takes about 8.5 minutes and runs outside CI. The synthesis figures
are the tool's estimate before layout, and `make pnr` is not scripted yet.

## Known issues

| Issue | Reason |
|---|---|
| CHECK_G1, VERIFY_FAST and VERIFY_AGG complete with INVALID | hbv_g1 and hbv_pair are not built, so every build runs as one without them |
| CHECK_G2 of a valid or infinity signature never completes | `test-top-check-g2` (listed; flag and range rejections pass). The phase table of the job table starts the screen together with a first-pass parse that does not write the load buffer, while the screen LOADs the signature from slot 8 and waits for it. This cause was found by reading, and the fix (a parse that writes the load buffer in that row) is not applied or run yet. `make test` skips this test because each hung case waits out its cycle limit (about 40 minutes in all); run it with `make known-slow` |
| `test-top-regs`, `test-top-no-pairing` fail (listed, not failing CI) | BUILD reads HAS_PAIRING 0 and HAS_G1 0, because those units are not built |
| `test-top-validate` fails (listed) | VERIFY with the table unlocked gives INVALID, not NO_CONSTANTS, because VERIFY is not built |
| `test-top-rings` fails (listed) | with the completion ring full, only 4 finished jobs are held rather than one per context, so fewer descriptors are fetched than the specification implies |
| VERIFY_AGG records | hbv_parse checks a pair record's length but neither fetches the key it points to nor passes the message address to hbv_xmd |
| CHECK_G1 key size | the job table sizes a CHECK_G1 key by kfmt, while the specification fixes 48 compressed bytes |
| Mutants M13 (`test-parse`) and M22 (`test-jobs`) survive | both waived in `dv/mutants/known_survivors.txt`: M22 proved equivalent with eqy, M13 shown equivalent only with flush held low |
| CI takes about 22 minutes on 8 cores | above the ten-minute aim, mostly Verilator builds of the whole top (two builds) and of the mutant copies |
| 24 of the 30 mutant rows are drawn | the remaining rows are for hbv_g1, hbv_pair and the top level |
| Simulation and synthesis may differ in a few functions | the elaboration check warns that some functions read signals that are not their arguments (hbv_sched_ready, hbv_csr) |
| RAM wrapper read during write with macros | without write-through, a same-cycle read and write of one address returns unknown data in the macro model; units other than the operand store were not checked for it |
| An SWU output on the isogeny kernel | the map returns (X : 0 : 0), which is not a valid infinity; not reachable from a hash in practice and not tested |
| Reset alone with bursts outstanding | DRAIN and BUS_IDLE are in the registers, but no test drives them before a reset yet |
| Coverage, formal proofs, `make pnr`, gate-level runs and equivalence checks | not set up yet |

## Conformance

The SWU map's constants (the isogenous curve, Z and the 3-isogeny) are derived
by the reference model and loaded by the host. Conformance to the published
hash-to-curve suite's constants and test vectors cannot be run here, so the
hash output is checked only against the reference model with the derived
table.
