Design review
=============

The architecture was reviewed before any RTL was written, and read a second
time later. Each row below gives a failing case worked
through in the review, its severity, the fix now in the design or the
specification, and the test or run that checks it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - R1
     - HASH_G2: the DONE barrier reached the job table before the result
       stores had issued, so the job committed OK and the flush dropped the
       stores. An error response on the result write came after the commit and
       was lost.
     - high
     - DONE and FAIL are barriers in the context queue. HASH_G2 commits only
       after the last write response of its result, and an error response
       commits BUS_ERROR. The completion tail moves only after the completion's
       own write response.
     - ``test-top-split``: the result split at a 4 KiB boundary with DECERR on
       the upper half completes BUS_ERROR after the error response. The
       completion checker requires result bytes before an OK completion.
       Unit: ``test-jobs``.
   * - R2
     - A flag branch read a flag before the operation writing it had issued,
       so a stale value could accept a forged signature.
     - high
     - Flag writers are counted from the push into the context queue to the
       write-back, and a flag branch waits for zero.
     - ``test-sched`` (flag busy counts), ``test-seq`` (the flag shows a wrong
       value while a writer is pending, so an early read fails),
       ``test-pair`` (the test for one in both directions) and
       ``test-top-verify`` (OK against INVALID for a wrong signature, a wrong
       message and a swapped pair, and subgroup and curve checks that pass and
       fail).
   * - R3
     - An in-place Fp2 square read its own first result as a source.
     - medium
     - A macro-operation reads every source before any of its results can be
       written, so a destination may alias a source. Fp2 multiply and square
       are native in the multiply lane.
     - ``test-fmul`` and ``test-sched`` with aliased destinations.
   * - R4
     - Sign and infinity bits of compressed points were unreadable, and parity
       tests ran on Montgomery values, so about half of decompressions and
       sgn0 choices were wrong.
     - high
     - LOAD sets the sign and infinity flags from the load-buffer side bits.
       Parity and half-range flags come from a product by raw one.
     - ``test-map``: sgn0 cases where Montgomery and canonical parity differ,
       and signature decompression with both sign bits. ``test-top-sign``:
       CHECK_G1 and CHECK_G2 with either sign bit on points whose Montgomery
       form has the other sign (and a G2 point with y.c1 = 0). A CHECK accepts
       either root, so VERIFY_FAST jobs carry such a key and signature and must
       complete OK, and INVALID with either sign bit flipped.
   * - R5
     - Two SWU maps in lockstep with a 4- or 5-bit window needed 64 to 96
       registers, against 60 free.
     - medium
     - A 3-bit sliding window from an exponent digit ROM, 48 registers for both
       maps.
     - ``test-map``.
   * - R6
     - A bus error in mid-key left half a key in parse and the load buffer,
       which the next job of the context completed. A late report failed the
       new job.
     - high
     - Generation numbers on every load-buffer write, report, burst and page
       grant, and stale ones dropped. The drain waits for every unit's idle
       bit and clears the load buffer.
     - ``test-jobs`` (stale reports), ``test-orf`` (stale load-buffer writes),
       ``test-parse-flush-race`` (a report of a flushed command is dropped).
       ``test-top-verify-busy``: a bus error on the last beat of a 64-key table
       with 15 jobs running, then an abort of its tag. ``test-top-reuse``: the
       same error and abort behind 15 HASH_G2, CHECK_G1 and CHECK_G2 jobs, then
       a VERIFY_FAST admitted while those still hold the other contexts, so it
       runs in the failed job's context and completes OK.
   * - R7
     - The pair pool leaked pages to aborted waiters, and a double release gave
       one page to two jobs.
     - high
     - Pending requests are withdrawn at drain, pages are owned by context and
       generation and released once.
     - ``test-top-pool``: a VERIFY_AGG aborted while it waits for two pages,
       then a VERIFY_AGG of two records that holds one page and completes
       INVALID while two jobs that need all 16 pages wait. They are granted
       the pages only after that completion, one after the other, and end
       BUS_ERROR on their first message, as the model gives.
   * - R8
     - A bus error on a descriptor fetch or on a completion write lost a
       completion or replayed an old one.
     - medium
     - That queue stops, the error is logged and interrupts, and the ring
       pointer and the host's restart follow the interface specification
       (Error log), so no descriptor loses or repeats its completion.
     - ``test-csr`` (fetch and completion errors, then restart, one completion
       per descriptor).
   * - R9
     - A constant-table or DST load was torn by an admission between writes.
     - medium
     - Unlock is refused while any job is in flight or being validated, writes
       are accepted only while unlocked, and jobs needing the constants get
       NO_CONSTANTS while unlocked. DST loads are staged and committed in one
       step, refused while jobs run.
     - ``test-csr``, ``test-jobs``.
   * - R10
     - VERIFY_FAST exceeded 300,000 cycles because each Karatsuba Fp2 multiply
       expanded into Fp operations held its context for about 38 cycles.
     - high
     - Native Fp2 multiply (three slots, lazy reduction) and square (two slots).
     - ``test-fmul``, and ``make figure-verify-fast`` for the VERIFY_FAST
       figure (see P10).
   * - R11
     - With half the traffic malformed, a bad flag byte in the last key was
       found only after the field work on all earlier keys.
     - high
     - A first pass fetches and parses every encoding and record before any
       field work. Compressed points are screened there, and a second pass
       fetches again.
     - ``test-parse`` (pass 1). ``make perf-robust`` measures the
       robustness figure (see S3).
   * - R12
     - Linear operations were undercounted, and the linear lane would have
       capped the multiplier below 80%.
     - medium
     - Native Fp2 products remove most linear operations, and the budget was
       recounted.
     - ``test-map`` prints operation counts, and ``make perf`` reports the
       issue slots used in each lane.
   * - R13
     - The scheduler's one-cycle loop was two dependent arbiters with a bank
       check between them, about 3.3 ns against 2.5 ns.
     - medium
     - One copy of each bank per lane and one lane per context head, so the
       arbiters run in parallel. Readiness and write reservations are computed
       a cycle ahead.
     - ``make synth-sched``: met at 2.5 ns, built with 150 ps held back.
   * - R14
     - NOT_ON_CURVE for a compressed key came only after the earlier keys'
       square roots and subgroup checks.
     - medium
     - The Legendre lane screens every compressed point in the first pass.
     - ``test-fmul``, which times 128 and 256 symbols.
   * - R15
     - The VERIFY_FAST per-phase estimates were low.
     - medium
     - The budget was recounted to about 200,000 cycles.
     - ``make figure-verify-fast`` (see P10).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - S1
     - An abort after the result write had started completed ABORTED, yet the
       result still reached host memory, possibly after the host had reused
       the buffer.
     - high
     - The start of the result write is a point of no return. A later abort
       has no effect, and the job completes with OK or BUS_ERROR.
     - ``test-jobs`` and ``test-top-abort`` (abort after the result write has
       started: OK with the result present).
   * - S2
     - A point of small order (order 13 in G2, or the G1 point with x = 0 of
       order 3) reaches infinity inside the subgroup-check ladder. Infinity
       then stays (0, 0, 0) and the final comparison holds, so the point
       passes.
     - high
     - Both subgroup checks fail with NOT_IN_SUBGROUP when the ladder's final
       Z is zero, which no valid point other than infinity gives.
     - ``test-map``: an order-13 G2 point whose ladder passes through
       infinity fails with NOT_IN_SUBGROUP. ``test-g1`` and
       ``test-top-check-g1``: the x = 0 point of order 3, with either sign,
       fails with NOT_IN_SUBGROUP.
   * - S3
     - A VERIFY_AGG whose last key is outside the subgroup held the whole pair
       pool through 126 hashes before failing, which cut good-job throughput
       far beyond the 10% allowed.
     - medium
     - Every key is decompressed and subgroup-checked, and infinity rejected,
       before pages are requested or any message is hashed. The per-pair pass
       checks again.
     - ``test-jobs`` (phase order of VERIFY_AGG). ``make perf-robust``, whose
       malformed jobs include a VERIFY_AGG of 127 records with the last key
       outside the subgroup.
   * - S4
     - The status of an infinity signature was undefined, and in VERIFY_AGG
       the readings disagreed between OK and INFINITY.
     - medium
     - An infinity signature completes with INFINITY in every opcode that takes
       a signature, decided from its flag bits before any field work.
     - ``test-map``, ``test-parse`` (infinity of every encoding in both
       readings), ``test-top-check-g2`` and ``test-top-verify`` (the infinity
       signature in both verify commands, with the pair set (K, m), (−K, m)).
   * - S5
     - After a reset with reads outstanding, a fabric that was not reset
       returned old data that was taken as a new descriptor.
     - medium
     - The specification requires the fabric to be reset with the block, or
       the host to set DRAIN and wait for BUS_IDLE before reset. Both bits are
       in the registers.
     - ``test-top-reset-drain``: DRAIN and BUS_IDLE with reads and writes
       outstanding, the block alone reset while the memory keeps running, then
       jobs of every kind, and the same with the fabric reset in
       mid-traffic. ``test-top-drain-idle``: DRAIN swept across the
       completion writes of three CHECK_G2, each point followed by a reset of
       the block alone, with and without G1. ``test-dma``: requests taken
       under DRAIN leave BUS_IDLE set, and the memory master's proof checks
       that BUS_IDLE follows the bursts at the port.
   * - S6
     - A linear operation into a bank that other contexts' products kept busy
       was held without bound, because aging ranks contexts only within a
       lane.
     - medium
     - A linear operation held past an age limit blocks multiply issues whose
       write-back would take its bank's slot, so it issues within a stated
       bound.
     - ``test-sched`` held Fp and Fp2 additions against a full multiply lane,
       and the bound assertion (114 cycles).

Review of the pair store, the pool and the verify phases
--------------------------------------------------------

The pair numbering, the pool pages and the phases of both verify commands were
reviewed in the same way before their RTL was merged, from the architecture
and the change alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - P1
     - The change listed no signature phases for VERIFY_AGG, so its Miller
       loop would read a pair 0 left by the context's previous VERIFY_FAST and
       a forged signature could pass.
     - high
     - VERIFY_AGG decompresses and subgroup-checks its signature and stores
       (−g1, signature) as pair 0 before any key is checked, as VERIFY_FAST
       does.
     - ``test-jobs`` (phase reference). ``test-top-stale-pair``: 16 VERIFY_FAST
       jobs of one signature, one in each context, are aborted once they hash,
       after pair 0 is stored. A VERIFY_AGG whose records verify only against
       that signature then completes INVALID, and one with its own signature
       OK.
   * - P2
     - A page request still on its way to the allocator when its job ends
       could be granted to the dead job and hold the pool.
     - high
     - The job table holds a context's flush while a command of it, the page
       request included, waits in its output register. The request therefore
       reaches the allocator before the flush, which withdraws it, and a
       flush beats a grant of its own context in the same cycle.
     - ``test-pages`` (flush of a waiting head and of a waiting request behind
       it, flush against grant). ``test-top-pool``: a VERIFY_AGG aborted while
       it waits for pages, after which jobs that need all 16 pages are granted
       them. The race of a request still on its way is left to the unit test.
   * - P3
     - One ABORT of 16 jobs with one tag ends 16 page holders at once, and a
       flush port of one context per cycle could lose 15 releases.
     - medium
     - The job table queues flushes and sends one context per cycle, so every
       ended job is flushed, one cycle apart.
     - ``test-top-pool``: one ABORT ends 15 page holders that share a tag, and
       two jobs that each need all 16 pages are then granted them in turn. They
       end BUS_ERROR on the first message read after the grant, because a job
       that hashes 121 or more messages is too long for the test.
   * - P4
     - VERIFY_AGG reads every record and key three times (first pass, the key
       check before pages, the per-pair pass), but its byte budget allowed two
       readings, so a valid job with long messages failed BAD_LENGTH.
     - medium
     - The VERIFY_AGG budget counts three readings of each record and key, and
       the specification says a job may read its inputs up to three times.
     - ``test-jobs`` (budget reference).
   * - P5
     - With two faulty inputs, the status depended on memory timing (a
       squareness failure of key 0 against a flag fault in key 1).
     - medium
     - The specification says that a job whose inputs hold more than one fault
       may complete with the status of any of them. The model and the directed
       cases keep one fault per job.
     - Directed cases of the model (one fault each).
   * - P6
     - A key rewritten by the host to the infinity encoding between the two
       readings got NOT_IN_SUBGROUP, a status of neither reading, because the
       second LOAD of a compressed G1 key sees only its sign.
     - medium
     - The parser fails the job with INFINITY on an infinity encoding of any
       input, in both readings. The G1 screen also fails it, and the second
       pass reads only the sign.
     - ``test-parse`` (infinity of every encoding in both passes),
       ``test-g1``. ``test-top-rewrite``: the host rewrites a key or signature
       between its readings. A rewrite to infinity completes INFINITY (CHECK_G1,
       CHECK_G2 and a VERIFY_FAST key), and other rewrites complete with the
       status of one of the readings.
   * - P7
     - For an AFFINE_TRUSTED key with only I set, INFINITY and NOT_ON_CURVE
       were both possible.
     - low
     - The specification decides infinity from the encoding's bytes before any
       field check, for every input.
     - ``test-parse``.
   * - P8
     - The build without G1 ran VERIFY_AGG with trusted keys, against the
       specification, which said that build lacked VERIFY_AGG.
     - medium
     - The specification now states the new rule. Trusted keys are never
       subgroup-checked in any build, and the G2 unit checks them on the curve
       and stores them in the build without G1.
     - ``test-jobs`` (reduced builds), ``test-map`` (trusted key on G2),
       ``test-top-no-g1-curve`` and ``test-top-batch-absent`` in that build.
       Its full top-level test (``test-top-no-g1``) is outside CI.
   * - P9
     - An off-curve trusted key in record 126 of a VERIFY_AGG was found only in
       pass 2, far beyond the 60,000-cycle NOT_ON_CURVE target.
     - medium
     - The first-pass screen checks trusted keys on the curve and fails at
       the first bad key. It runs on the G1 unit, and on the G2 unit in the
       build without G1.
     - ``test-g1`` (affine screen, an off-curve key first of 21 and last of
       128), ``test-g2`` (the G2 unit's screen, runs of up to 127 keys),
       ``test-top-no-g1-curve`` (record 0, a middle record and record 126
       of 127 behind 12 HASH_G2 jobs, without G1 and in the default build).
   * - P10
     - The phase budgets left out the key aggregation and the aggregate's
       inversion, and the signature square root was too low.
     - low
     - The phases are measured rather than estimated.
     - ``make figure-verify-fast``.

Faults found in simulation
--------------------------

Faults that a test found after the reviews are listed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - T1
     - A flush in the cycle after the scheduler granted an FP2_LOAD from the
       load buffer let the second LOAD slot read a slot that the flush had just
       cleared. The word went only to the flushed context, but the load buffer
       relies on reading only valid slots for its macro's collision rule, and
       its assertion stopped the run. A VERIFY_AGG aborted in its signature
       screen showed it.
     - medium
     - The scheduler still issues the rest of an operation granted before the
       flush of its context, so that its write-backs release the scoreboard,
       but a load-buffer source in those slots reads constant entry 0 instead.
     - ``test-top-abort-verify``. ``test-sched``: the testbench clears a
       flushed context's load-buffer slots, and one run flushes often enough
       to land between the two slots of an Fp2 load.
   * - T2
     - The same flush during an FP2_LOAD from the pair store or an FP2_STORE to
       it let the second slot read or write the pair store of the flushed
       context. A write to a private pair slot landed, because the context's
       generation changes only at its next admission, and pool pages were
       already released, so a pool write was dropped. The scheduler unit test
       showed it (7 reads and 9 writes in one run) once it aimed flushes at
       pair-store slots.
     - low
     - A pair-store source in the remaining slots reads constant entry 0, as a
       load-buffer source does, and a STORE to the pair store carries the
       previous generation, so the operand store drops it. The assertion
       ``a_no_pair_after_flush`` checks every linear issue of a context flushed
       since its last linear grant.
     - ``test-sched``: the flush-often run flushes the context of a quarter of
       the pair-store slots it sees, and the cover points
       ``pair_load_flushed`` and ``pair_store_flushed`` count the flushes that
       leave slots to issue.

Review of the transport registers
---------------------------------

The four-context layout failed timing on three paths that cross the
floorplan: the pair-store write data out of hbv_fmul (``store_o``, one register
driving 85 macro pins), the operand store's read data into the linear lane
(``lin_req_i``) and the scheduler's issue into the register files' address
pins. We give each such path a register stage in the RTL, placed by the group
of macros it serves, so that no register drives more than one group.

.. list-table::
   :header-rows: 1

   * - Path
     - Register
     - Copies
     - Cycles added
   * - Issue to the read address of the macros
     - read enable and address (with the Legendre operand's address)
     - one per macro copy of each bank, one per read port of the constant
       table, one for the load buffer and one per macro column of the pair
       store
     - 1 from issue to write-back, none on the turnaround
   * - Operand mux to the lane inputs
     - lane request with both operands (``mul_req_i``, ``lin_req_i``)
     - one per lane
     - 1
   * - Lane write-back to the banks
     - write enable, address and data after the multiply/linear select
     - one per bank, feeding both read copies of the bank
     - 1
   * - Lane write-back to the scheduler
     - valid, context, destination and flag fields
     - one
     - 1, in the cycle of the bank write
   * - Store to the pair store
     - write enable, slot, word, context, generation and one 64-bit data
       column
     - one per macro column (six)
     - 1

The Legendre operand already reaches its lane through a register, which now
takes its word one cycle later. The copies of one register are equivalent, so
synthesis would merge them. Each copy carries a keep attribute, which the
synthesis tool documents as keeping a register apart from an equal one.

Latencies
~~~~~~~~~

Every latency is derived from the constants of the package's latency section,
and the scheduler, the unit testbenches and the proof harness take them from
there.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``XPORT_RD_ADDR``
     - 1
     - issue to the read address at the macros
   * - ``XPORT_RD_DATA``
     - 1
     - operand mux to the lane input
   * - ``ORF_RD_LAT``
     - 3
     - issue to the operands at the lane input (``XPORT_RD_ADDR`` + 1 +
       ``XPORT_RD_DATA``)
   * - ``XPORT_WR``
     - 1
     - lane output to the macro write, for write-backs and stores alike
   * - ``MUL_WB_LAT``, ``LIN_WB_LAT``
     - 28, 8
     - issue to the bank write and the scheduler's write-back
       (``ORF_RD_LAT`` + ``MUL_LAT`` or ``LIN_LAT`` + ``XPORT_WR``)
   * - ``ORF_FWD``
     - 2
     - bank writes after a read that its lane request still takes from the
       lane outputs (1 + ``XPORT_WR``)

Both write paths, to the banks and to the scheduler, get the same register,
so a write-back reaches its bank and the scheduler in the same cycle. A store
reaches the pair store with the same latency as a linear write-back.

Forward from the lane outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the registers alone, a dependent product issued 27 cycles after the
product it depends on (29 after an Fp2 multiply), and ``make
figure-verify-fast`` measured 316,514 cycles against the limit of 300,000. We
therefore hide the two added cycles on the dependent path.

* The read mux of each lane compares a register source with the write-backs
  leaving the two lanes in that cycle and with a copy of those of the previous
  cycle, which is kept beside the lanes. A match replaces the word from the
  macros, the newest write first. These are the writes that land in the bank
  in the two cycles after the read.
* The Legendre operand and the pair store take no forward.

Scheduler bookkeeping
~~~~~~~~~~~~~~~~~~~~~

* The in-flight table inserts a slot at ``MUL_WB_LAT`` − 1 or ``LIN_WB_LAT``
  − 1 entries ahead (one more for a split read), and its depth grows to
  ``MUL_WB_LAT`` + 1 and ``LIN_WB_LAT`` + 1. Entry 0 lands in the bank in
  the cycle the scheduler sees its write-back.
* A source is released by a write-back due within ``BypassCycles`` = 3 +
  ``XPORT_RD_ADDR`` + ``ORF_FWD`` = 6 entries. The Legendre operand and a pair
  LOAD after a STORE use the window without the forward, 3 +
  ``XPORT_RD_ADDR`` = 4.
* A busy bit clears ``ClearAhead`` = ``XPORT_RD_ADDR`` + ``ORF_FWD`` = 3
  cycles before its write lands, which is as early as the first read that
  could still miss it. A destination is released only by a write whose busy
  bit clears by the grant, so a new writer of a register waits no longer than
  before the transport registers, and its own write lands long after the old
  one. The entries below ``ClearAhead`` no longer release anything, because a
  busy bit beside them belongs to a later writer. They keep the context from
  being quiet or idle until they land.
* The bank reservation records start ``LIN_WB_LAT`` + 2 entries ahead of the
  cycle in which readiness is computed (10 instead of 7), one cycle for the
  grant and one for the issue. Multiply and linear write-backs shift by the
  same cycles, so the window and the age rule are unchanged.
* A STORE stays in the table until it reaches the pair store, so a LOAD of the
  pair store and the DONE barrier wait for it as before.
* Flag writers count until their write-back reaches the scheduler, which is 3
  cycles later than before. A flag reader and a second writer of a flag wait
  that much longer.

Margin of the early busy clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A copy of the scheduler that clears a busy bit one cycle earlier
(``ClearAhead`` + 1) passes every scheduler run and ``sched.mul``, so we worked
through the pipeline to see whether that cycle is needed. It is not: the
copy issues every reader exactly when the design does, and only a new writer
of a register one cycle sooner, which is safe.

* Readiness is computed from the busy bits a cycle before the grant, and the
  first slot issues the cycle after the grant. A busy bit cleared in cycle t
  is first seen by the readiness of cycle t + 1, so the earliest read that
  can rely on it reaches the macros at t + 3 + ``XPORT_RD_ADDR``. The write
  lands at t + ``ClearAhead``. A lane operand takes it up to the end of its
  forward window, and the Legendre operand only up to its read at the macros
  (before it without write-through). The clear may therefore come as early as
  ``MacroBypassCycles`` cycles ahead, which is 4 with write-through and 3
  without, against a ``ClearAhead`` of 3 and 1.
* Within that bound the clear point changes no source readiness. Every write
  at or above ``ClearAhead`` holds its busy bit (``a_mul_wb_busy``,
  ``a_lin_wb_busy``), and a register has at most one such write, because a
  new writer is granted only once the old write is within two entries of its
  clear. A busy source is released by a write in the window from
  ``ClearAhead`` to ``BypassCycles`` (to ``MacroBypassCycles`` for the
  Legendre operand). Together these make a source free exactly when no write
  of it lies at or above ``BypassCycles`` (``MacroBypassCycles``) and no
  granted writer has yet entered the table, whatever ``ClearAhead`` is up to
  that bound.
* The destination release window starts at ``ClearAhead``, so the copy grants
  a new writer one cycle sooner. Its write still lands at least
  ``LIN_WB_LAT`` + 1 − ``ClearAhead`` = 5 cycles after the old one, beyond
  any forward window. The old busy bit clears at the latest in the new
  writer's grant cycle, where the new writer's set takes precedence.

Runs by hand on copies of the tree agree with these bounds. With ``ClearAhead``
+ 2 the random run of ``test-sched`` (seed 1) fails only on a Legendre
operand, at cycle 2,159. In the build without write-through, ``ClearAhead`` + 2
passes the six runs of ``test-sched-old-read`` tried (random, both flush
runs, turn, Fp2 chain, Fp2 hold), and ``ClearAhead`` + 3 fails the random run
on a Legendre operand and on wrong registers. With ``ClearAhead`` + 1 the
product turnaround stays at 25 and 27 cycles. We keep ``ClearAhead`` as it
is: moving it would change when new writers issue, and with it the measured
figures, for no gain in safety. No mutant row is drawn for the copy, which
survives every test.

The bounded proofs check the clear as the design sets it. ``sched.mul`` (13
cycles, registers 0 and 1) and ``sched.deep`` (20 cycles, register 0) run a
linear lane of 2 cycles, a multiply lane of 8 and Legendre symbols, with
write-through, and pass. ``sched.deep`` checks the first read of a multiply
result through the forward window, issued at step 16 and checked at step 19.
On copies, ``ClearAhead`` + 2 fails ``sched.mul`` at step 11, where a
Legendre operand reads its register at the macros one cycle before the linear
write to it lands, and ``ClearAhead`` + 1 passes ``sched.mul`` and ran to step
16 of ``sched.deep`` without a counterexample before it was stopped. The
proofs are bounded, and none runs without write-through.

Pool ownership
~~~~~~~~~~~~~~

Each column copy of the store register checks the page owner and the
context's generation in the cycle it reaches the macro, against the owner
table of that cycle. A STORE of an aborted job that is still in the register
is dropped there, even when its page was released and granted to another job
meanwhile. Page release does not wait for the STORE. An assertion on each
column checks that no pool write reaches a macro for a page not held by the
writer's context and generation in that cycle.

A flush in the cycle of a LOAD's issue clears its load-buffer slot before the
read reaches the load buffer. The read and its take are dropped in the
transport register, and the lane gets zero for the flushed context.

Turnaround and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~

The read address register delays a dependent's read as much as the product's
write, and the forward hides the other two registers, so a dependent product
issues 25 cycles after the product it depends on (27 after an Fp2 multiply),
as before and within the limit of 28 plus the transport registers (``make
test-sched``). What remains slower is a flag branch or barrier (3 cycles), a
LOAD of the pair store after a STORE (2 cycles) and the Legendre operand
(1 cycle). The measured figures are under Measured results in the README.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - L1
     - A job is aborted while one of its STOREs is still in a transport
       register. Its pages are released and granted to the next job, and the
       late STORE lands in the new holder's page.
     - high
     - The pair-store write checks the page owner and the generation in the
       cycle it reaches the macro, per column copy.
     - Assertion on every pool write at each column. ``test-orf``: a STORE
       whose page is granted to another context while the STORE is in its
       transport register is dropped, and random traffic changes owners with
       STOREs in flight. ``test-top-abort-pool`` aborts page holders in their
       per-pair work and the next jobs complete OK. ``test-top-abort-transport``
       aims the flush of a page holder at a STORE burst of its Miller loop
       while another job waits for the page. Each round counts the burst's
       STOREs that land before the release, reach their column while the page
       is free and reach it after the grant to the waiting job. The burst comes
       a few cycles off its prediction, so the first round aims at the
       burst's first STORE and a further round, up to three, runs while a case
       has been seen at fewer than two offsets of the flush, aimed at an offset
       not seen yet. The test fails if a case is still seen at fewer than two
       offsets. The owner check drops every late STORE
       (cover points ``cov_transport.*``), a testbench checker with its own
       owner table sees no pool write to a page its writer does not hold, and
       the waiting jobs complete as the model gives.
   * - L2
     - The added registers lengthen the turnaround, so fewer operations are
       in flight per context and multiplier use could fall below 80%.
     - medium
     - The lane requests forward the write-backs still in transport, and the
       scheduler's tables count the added cycles from the package constants.
     - ``make test-sched`` (turnaround exactly 25 and 27), ``make perf``,
       ``make perf-robust`` and ``make figure-verify-fast``.
   * - L3
     - With the read address in a register, a LOAD issued in the cycle of its
       context's flush reaches the load buffer after the flush has cleared the
       slot.
     - medium
     - The read is dropped in the transport register and the lane gets zero.
     - ``test-orf`` (a flush in the cycle of a LOAD) and ``test-sched``.
   * - L4
     - The in-flight table's insert index, depths, bypass window and
       reservation base held the old latencies implicitly, so a change of one
       latency would let a dependent read a stale word.
     - high
     - All of them derive from the package constants, and the reservation base
       is ``LIN_WB_LAT`` + 2.
     - ``test-sched`` checks the turnaround equals the derived figure, with and
       without write-through (``test-sched-old-read``, 28 and 30). The
       scheduler's operand check takes its due cycles from ``XPORT_RD_ADDR``
       and ``ORF_FWD``: the last earlier write to a source must reach the
       bank by the read at the macros, or by the end of the forward window
       for a lane operand. It passes in the four scheduler runs of ``make
       formal``, and the random run and ``sched.bmc`` fail when a copy of
       the scheduler releases sources one cycle beyond the forward window.
       The proofs ``sched.bmc`` and ``sched.mul`` pass. ``sched.mul``
       reaches reads of linear results and Legendre operands in flight, and
       ``sched.deep`` (``make formal-deep``) reaches a read of a multiply
       result in flight on one register, at a multiply lane of 8 cycles. A
       multiply lane shorter than the linear lane + 5 cycles is stopped by
       an elaboration check that names the limit, because the bank
       reservation window then reaches past the multiply write-back table. The same check flags a word written
       by a younger macro-operation. An elaboration error on the unit's own
       lane latencies stops a build in which a younger write could reach
       the forward window of an older read. It fires at a linear lane of 1
       cycle. On a copy with the check as it stood before, which passes that
       lane, ``sched.bmc`` at 1 cycle finds a counterexample at step 12; the
       trace was not written out, so the failing property was not named.
   * - L5
     - The scheduler cleared a busy bit at the lane output while the bank was
       written a cycle later, or a new writer's busy bit was cleared by the old
       write still in transport.
     - high
     - The scheduler sees each write-back in the cycle of the bank write, busy
       bits clear ``ClearAhead`` cycles before it, entries past their busy bit
       release nothing and keep the context from being quiet or idle until
       they land.
     - ``a_mul_wb_busy``, ``a_lin_wb_busy``, ``a_operands_free`` and the
       random and flush runs of ``test-sched``.
   * - L6
     - A Legendre read or a pair LOAD treated as if it took the forward would
       read a word before its write lands.
     - medium
     - Both use the window without the forward, and the Legendre pipeline,
       ``leg_ready_o`` and idle cover the added stage.
     - ``a_leg_source_free``, ``test-orf`` (Legendre reads beside lane reads
       of the same banks, pair STORE then LOAD), ``test-sched``.
   * - L7
     - Equivalent register copies merged by synthesis drive every group from
       one flop again.
     - medium
     - A keep attribute on every copy.
     - Read by hand in the default build's netlist of ``make synth``: four
       bank copies of the write address and data (8 and 384 bits each) and
       six column copies of the pair store's read index and write data (12
       and 64 bits each) are there. No make target counts them.
   * - L8
     - A transport valid bit without reset writes a random word in the first
       cycle.
     - medium
     - Every valid and enable of a transport stage is reset, data are not.
       The RAM wrapper's range checks start after the first edge.
     - ``test-orf`` with random initial values, ``test-top-hash``.
   * - L9
     - The owner table and the generations reach the six pair-store columns
       without a register.
     - low
     - The paths are timed as they stand and listed in the architecture's
       Floorplan section.
     - The timing report of ``make pnr``.

Review of hash to G1
--------------------

The hash to G1 plan was read once more before its RTL, across the whole design:
ordinary operation, limits and errors, and the budgets. The reading recounted
the work of one HASH_G1 (about 2,350 products and a dependent chain of about
1,360) and found the expansion length, hash_to_field, the sqrt_ratio exponent,
the exceptional case, the polynomial degrees, the cofactor, the builds and the
release 1.0 targets sound.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - G1-1
     - The commit rule named HASH_G2 alone, so a HASH_G1 would commit OK at
       its DONE barrier. An error response on its result write would be lost,
       and the host could read OK before the 96 bytes were in memory.
     - high
     - Every opcode that writes a result commits after the last write
       response of that result, and an error response commits BUS_ERROR. The
       point of no return is the start of the result write for both hashes.
     - ``test-top-hash-g1``: the result split at a 4 KiB boundary with an
       error response on its last part completes BUS_ERROR. The completion
       checker requires the result bytes before an OK completion.
       ``test-top-hash-g1-abort``: an abort after the point of no return
       leaves OK and the whole result. Unit: ``test-jobs``, and the job
       table's assertion that a job writing a result commits OK only after an
       error-free write response.
   * - G1-2
     - A host loads and locks the G2 part of the constant table alone. A
       HASH_G1 reads entries that were never written and completes OK with a
       point off E1.
     - medium
     - A written bit per loaded entry, cleared at unlock and set by the
       entry's twelfth word. The lock records whether each part is complete,
       and a job whose part is incomplete ends NO_CONSTANTS.
     - ``test-top-hash-g1-consts``: the G2 part alone (HASH_G1 NO_CONSTANTS,
       HASH_G2 OK), the G1 part alone (the reverse) and one entry short of
       its last word. Unit: ``test-csr``, ``test-jobs``. Formal: the job
       table's proof that a job admitted with its part incomplete never
       commits OK, also run as concurrent SVA.
   * - G1-3
     - A u that maps onto a kernel point of the 11-isogeny makes the x
       denominator zero. The homogeneous image is (0 : 0 : 0), the complete
       formulas keep it, and the hash writes the infinity encoding with OK
       instead of the hash of the other image. The model could not find a
       kernel polynomial of degree 5 by factoring, because the 11-division
       polynomial splits into linear factors.
     - medium
     - The image is set to the identity by SEL on the zero flag of its
       denominator product. The model builds its kernel polynomial from a
       point of order 11 and solves for every u that reaches the kernel.
     - ``test-map``: each of the 16 kernel values of u as u0 and as u1, both
       together, and a kernel value beside an exceptional one, against the
       model. ``test-g1``: identity images and opposite images through the
       sum, cofactor clearing and affine conversion.
   * - G1-4
     - The budgets named no message length. A 4 KiB message takes 73 SHA-256
       blocks (about 18,700 cycles on one stream), past 50,000 cycles idle from
       about 1.2 KiB and past 3,500 cycles per completion from about 2.9 KiB.
     - low
     - Both budgets are stated for 32-byte messages and a 43-byte DST, as the
       HASH_G2 target is. Long messages are bound by SHA-256.
     - ``make perf-g1`` for the throughput and the idle figure at 32 bytes.
       ``test-top-hash-g1`` runs a 4,096-byte HASH_G1 and reports its cycles.

Review of batch verification
----------------------------

The batch verification plan was read once before its RTL, across the whole
design: ordinary operation, limits, errors and mode changes, and the budgets.
The reading recounted the slots (signature decompression and subgroup check
nearer 3,300 than 2,300, about 27,500 cycles per signature in a batch of 8
against about 43,000 as single VERIFY_AGG jobs), and found the batch equation,
the sign of −g1, the pair and page counts, the 2^−63 bound, the DRBG rate, the
seed sizes, stale generations and the reduced builds sound.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - B-1
     - A VERIFY_BATCH passes the NO_SEED check while an UNINSTANTIATE is
       accepted, because no job is in flight yet. Its first scalar request
       finds no DRBG, nothing answers it, and the job holds its pages forever.
       An INSTANTIATE whose self-test fails mid-traffic leaves waiting jobs
       the same way.
     - high
     - UNINSTANTIATE is refused while any job is in flight or a descriptor is
       validated or waits for admission. While the DRBG is not instantiated,
       every waiting and new request is answered with a failure, and the job
       commits NO_SEED. Admission sees the DRBG uninstantiated from the cycle
       an UNINSTANTIATE is accepted until the DRBG has taken it, so a
       descriptor validated in between ends NO_SEED without reading memory.
     - ``test-top-uninst-race``: UNINSTANTIATE swept from 10 cycles before to
       10 after the last beat of a VERIFY_BATCH descriptor, each point ending
       in one of the two orders. ``test-top-admission-race`` and
       ``test-top-seed-race``: the same sweep for an unlock and a lock of the
       constant table, DST commits, INSTANTIATE, RESEED, UNINSTANTIATE against
       a HASH_G2 and a clear of CTRL.ENABLE. ``test-top-drbg-commands``: UNINSTANTIATE
       against the admission of a VERIFY_BATCH. ``test-top-drbg-selftest``: a forced known-answer
       failure while 16 batch jobs wait, each ends NO_SEED, then VERIFY_AGG
       jobs that need the pages complete OK. Unit: ``test-csr`` (refusal
       against a job, validation and the admission race), ``test-drbg``
       (failure answers), ``test-jobs`` (NO_SEED with its drain and page
       release).
   * - B-2
     - A signature or compressed key outside its subgroup in record k is
       found only at record k, after k − 1 records of hashing. Good
       throughput with half the jobs malformed falls about 29%.
     - high
     - A checks phase after the pages and before any hashing decompresses
       and subgroup-checks every signature and compressed key, and stores
       the affine points in Q and P of each record's pair.
     - ``test-jobs`` (row order), ``test-top-batch-rejections`` (the
       subgroup faults at the first and last record), and the robustness
       phase of ``make perf-batch``.
   * - B-3
     - A 127-record batch with compressed keys puts 254 symbols into a
       Legendre lane sized for 128 within 30,000 cycles. NOT_ON_CURVE on the
       last key of the second of two such batches comes near 109,000 cycles.
     - medium
     - Eight Jacobi engines, so that 256 symbols finish within 30,000 cycles.
     - ``test-fmul`` (128 and 256 symbols), ``make figure-batch-rejections``.
   * - B-4
     - Each sequencer's scalar valid bit was cleared only by a flush. In
       record 2 the G2 ladder passes its wait on r1 while r2 is held behind a
       reseed, and a valid batch ends INVALID. A scalar arriving mid-ladder
       would mix two scalars' windows.
     - medium
     - Each core clears its valid bit when its ladder reads the last window.
       The job table asks for the scalar of record i + 1 only after the G1
       routine of record i is done.
     - ``a_scalar_write_invalid`` in the sequencer core and
       ``test-seq-scalar-overwrite``, ``test-seq``, ``test-g1``,
       ``test-g2``, ``test-jobs`` (request order), and
       ``test-top-drbg-commands`` (the reseed interval reached at record 2,
       then RESEED, OK).
   * - B-5
     - A checker that compares delivered scalars with the model's stream
       fails a correct design when an aborted job's scalar is dropped, and
       when a RESEED accepted mid-traffic takes effect at a call that timing
       decides.
     - low
     - The checker watches every generate call at the DRBG, dropped ones
       included, and takes the call at which each command took effect from
       the same watch. The model applies the command there.
     - The scalar checker of the top-level testbench runs in every test of
       the default build. ``test-top-drbg-abort`` (a call dropped by an abort
       during its generate), ``test-top-drbg-commands`` and
       ``test-top-batch-mix`` (RESEED mid-traffic), ``test-drbg``.
