Hodder-BLS microarchitecture
============================

Hodder-BLS runs every job as a program of field operations on one shared field
unit. A job in flight owns one context: 64 Fp registers in the operand store, 16
load-buffer slots, 8 flags and a queue of 8 macro-operations in the scheduler. The
context's program runs in one of four microcode units, and the job table moves
it from unit to unit as the job's phases end. The host side fetches
descriptors, streams encodings and messages from host memory, and writes
results and completions back.

::

   AXI4-Lite --> hbv_csr <----------------- hbv_jobs (job table, phases, commit)
                   | rings, tables            | start        ^ DONE / FAIL
   AXI4 <--> hbv_dma <--> hbv_parse           v              |
                |            |       hbv_map hbv_g2 hbv_g1 hbv_pair
                +--> hbv_xmd |            | macro-operations  |
                        |    v            v                   |
                        +--> load buffer  hbv_sched ----------+
                             (hbv_orf) <--+  | issue
                                 ^           v
                                 |        hbv_orf operand read
                                 |           |
                                 |           v
                                 +------- hbv_fmul: multiply, linear and Legendre lanes

One clock (``clk_i``, 2.5 ns on ASAP7) and one active-low reset drive the whole
block. The reset is released through ``hbv_rst_sync``. Every parameter comes from
one ``hbv_cfg_t`` in ``hbv_pkg``: 16 contexts, 128 pairs, ``has_pairing`` and
``has_g1``. The layout build uses 4 contexts.

Field unit
----------

``hbv_fmul`` has three lanes that never stall. Inputs and outputs of the
multiply and linear lanes are always below p, and registers hold Montgomery
form with R = 2^384. A value enters Montgomery form by a product with R² mod p
and leaves it by a product with raw one.

Multiply lane
   A Karatsuba Montgomery multiplier that accepts one product every cycle and
   writes back 24 cycles later. Pipeline registers sit on feed-forward cut-sets,
   so every path from input to output carries the same number of registers. A
   modular pre-adder gives a·b, (a+b)(a−b) and 2ab. An Fp2 multiply takes three
   consecutive slots (a0b0, a1b1, (a0+a1)(b0+b1)) whose unreduced products are
   combined before the reduction, and writes two results. An Fp2 square takes
   two slots, (a0+a1)(a0−a1) and 2a0a1. A product can set the zero, parity and
   above-half flags of its result. The 384-bit product (``hbv_fmul_kara``) is
   three Karatsuba levels on 48-bit digits, with 27 leaves of up to 51 bits.
   Each leaf operand is summed per 17-bit piece with no carry between pieces,
   so no sum in that stage is wider than 20 bits. A leaf product is then the
   sum of nine 20 × 20-bit piece products and stays below 2^102.
Linear lane
   Add, subtract, negate, scale by 2, 3, 4 or 8, select on a flag, move, LOAD
   from the load buffer or pair store, STORE to the pair store or the result
   encoder, and flag logic. Its latency is 4 cycles. LOAD sets the sign and
   infinity flags from the load-buffer side bits.
Legendre lane
   Eight binary Jacobi-symbol engines behind a queue of four requests, each
   taking one reduction step per cycle. A non-residue fails the job at once
   with NOT_ON_CURVE. The operand may be in Montgomery form, because R is a
   square.

Parity and sign tests are only meaningful on canonical values, so microcode
takes them from a product by raw one.

Operand store
-------------

``hbv_orf`` holds the per-context state that the lanes read and write.

.. list-table::
   :header-rows: 1

   * - Array
     - Size at 16 contexts
     - Ports
   * - Register banks
     - 4 banks by register index bits [1:0], 256 words of 384 bits each
     - Two 1R1W copies per bank, written together, one read by each lane
   * - Constant table
     - 192 words of 384 bits, 0 to 63 fixed, 64 to 191 loaded
     - One read per lane per cycle
   * - Load buffer
     - 16 slots of 384 bits per context, with valid, side bits and generation
     - Written by hbv_parse and hbv_xmd, read by LOAD
   * - Pair store
     - 2 private pair slots per context and a pool of 128 in 16 pages of 8,
       12 words each
     - Read by LOAD, written by STORE

An Fp2 value is a register pair (2k, 2k+1), so its halves always lie in
different banks. A slot whose two sources share a read port (two registers of
one bank, or two constants) is read over two cycles, and its lane takes a
bubble. Every array above 4,096 bits sits behind ``hbv_ram_1r1w``, which maps it
onto the platform's register-file macros. The macros return undefined data for
a word read in the cycle it is written, so each wrapper instance either sets
write-through (register banks, pair store) or asserts that its user never does
that. The fixed constant table is a
generated ROM, committed with its generator.

Pair store
~~~~~~~~~~

A job numbers its pairs from 0. Pairs 0 and 1 sit in the two private slots of
its context. Pair k from 2 up sits in slot (k − 2) mod 8 of the ((k − 2) / 8)-th
pool page granted to the job. Both verify commands put (−g1, signature) in pair
0 and their data pairs from pair 1 up, so VERIFY_FAST never needs the pool and
VERIFY_AGG with n records needs ⌈(n − 1) / 8⌉ pages.

Microcode addresses a pair word by the pair number held in the sequencer and
the word offset. The sequencer turns the pair number into the physical slot
with the context's page list, which hbv_pair keeps, so the routines never see
physical slots. A pair slot holds T at words 0 to 5 (homogeneous projective on
the twist), Q at 6 to 9 (affine on the twist) and P at 10 and 11 (affine in
G1), all in Montgomery form. hbv_g1 stores P, hbv_g2 stores Q, and hbv_pair
sets T from Q when the Miller loop starts. The Miller loop also replaces P.x by
−3·P.x, which its doubling line uses, and the final exponentiation spills into
pairs 0 and 1, so a job's pair store holds its inputs only until the loop
starts.

A STORE to a pool slot lands only when its page is held by the STORE's context
and generation. A STORE from an older generation never lands in any slot.

Pool pages
~~~~~~~~~~

``hbv_pair_pages`` in hbv_pair grants the 16 pool pages. A job asks once, for 1
to 16 pages, after every key of the job has been checked, and only while it
holds no page and has no request waiting. A job that needs no page does not ask.

* Requests are granted whole and strictly in the order they were taken, at most
  one per cycle. A younger request that would fit waits behind an older one
  that does not, so no request starves.
* A request taken in cycle t can be granted from cycle t + 1. The owner table
  and the page list show the new pages from the cycle after the grant. The k-th
  page of a job is its k-th granted page, in ascending page number.
* The flush of a context at the end of its job (commit, failure or abort)
  releases every page it holds and withdraws its waiting request wherever it
  sits in the queue. Released pages can be granted in the next cycle. A flush of
  a context that holds nothing has no effect.
* When the head request would be granted in the cycle its own context is
  flushed, the flush wins and no page is taken.

A job that holds pages never waits on the pool, so the pool cannot deadlock.
If H is the longest time a job holds its pages, from grant to flush, a request
that finds k older requests waiting is granted within (k + 1)(H + 1) cycles.

Scheduler
---------

``hbv_sched`` holds a queue of macro-operations for each context. Only the
microcode unit that owns the context writes its queue, and a context issues in
order. A macro-operation issues as one unit in consecutive cycles of one lane.
Its sources and destinations are checked once, every source is read before any
of its results can be written back, and then its destinations are marked busy,
so a destination may alias a source.

An operation is ready when nothing in flight writes its sources, its
destinations or the flag it reads, and when each load-buffer slot it reads is
valid. Readiness is computed a cycle ahead and corrected against the
destinations issued in the current cycle. The busy state is an in-flight result
table with one row of 64 bits per context. A query decodes the register index
into one-hot, masks the row and reduces it, and selection uses priority
encoders, so no path contains cascaded compares.

Each lane has its own round-robin arbiter with aging. A context's head belongs
to one lane, so the two arbiters run in parallel. A linear operation is held
when its write-back would meet a multiply write-back in the same bank, which a
per-bank reservation record tells a cycle ahead. A linear operation held past
an age limit blocks the multiply issues that would take its bank's write slot,
so it too issues within a bound.

Each macro-operation expands into lane slots as below. In the table a0 is the
source a, a1 the next word of the same space, and likewise for b and d.

.. list-table::
   :header-rows: 1

   * - Macro-operation
     - Slots
   * - MUL, MUL_SD, MUL_DBL
     - one slot of the same form (a, b) to d
   * - FP2_MUL
     - MUL_FP2_LO (a0, b0) with no write, MUL_FP2_HI (a1, b1) to d0, MUL_FP2_CROSS to d1
   * - FP2_SQR
     - MUL_SD (a0, a1) to d0, MUL_DBL (a0, a1) to d1
   * - FP2_MUL_FP
     - MUL_AB (a0, b) to d0, MUL_AB (a1, b) to d1
   * - ADD, SUB, SEL, NEG, X2 to X8, MOV, LOAD, STORE, FLAG
     - one linear slot
   * - FP2_ADD, FP2_SUB, FP2_SEL, FP2_NEG, FP2_X2 to FP2_X8, FP2_MOV
     - the Fp slot on each half
   * - FP2_CONJ
     - MOV (a0) to d0, NEG (a1) to d1
   * - FP2_MUL_XI
     - SUB (a0, a1) to d0, ADD (a0, a1) to d1
   * - FP2_LOAD, FP2_STORE
     - two LOAD or STORE slots on consecutive words

A multiply-lane Fp2 operation carries its flag condition on its last slot only,
so its flag reflects the second half. A linear Fp2 operation carries the
condition on both slots and ANDs the second with the first.

The operand store returns the new word when a register is read in the cycle it
is written. The scheduler times its bypass for that and for the transport
registers and the forward of the Floorplan section, so a dependent product
issues 25 cycles after the product it depends on (27 for an Fp2 multiply). A
destination is released only by a write-back that lands before the new grant,
because an earlier release would let the old write-back clear the new busy bit.

An operation granted before the flush of its context still issues every slot,
so its write-backs release the in-flight result table. A LOAD slot issued after
the flush reads constant entry 0 instead of the load-buffer slot that the flush
has cleared or the pair store. A STORE slot to the pair store issued after the
flush carries the previous generation, and the operand store drops it.

The arbitration bounds, each checked by an assertion, are as follows.

* A context that keeps requesting the multiply lane is granted within 88 cycles.
* A context that keeps requesting the linear lane is granted within 72 cycles.
* A linear operation whose operands are ready issues within 114 cycles, even
  against multiply write-backs to its bank. After 16 cycles of holding it claims
  its destination banks, and multiply operations that would write those banks
  wait until it issues.

A DONE or FAIL barrier leaves the queue only when nothing ahead of it is queued
or in flight for its context, including flag writers and Legendre symbols. It
then goes to the job table.

Microcode units
---------------

``hbv_map``, ``hbv_g2``, ``hbv_g1`` and ``hbv_pair`` each hold a hand-written
microcode ROM and one instance of the microsequencer core ``hbv_seq_core``. The
core keeps, for each context it owns, a program counter, a return stack, loop
counters, the pair index and the exponent digit position. Each cycle it advances
one ready context and emits at most one macro-operation. A branch on a flag
waits until no writer of a flag of that context is queued or in flight, so it
never reads a stale flag. Algorithm choices use SEL rather than branches, so a
branch waits on a flag only for rejections and loop exits.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routines
   * - hbv_map
     - For G2: hash_to_field from the eight xmd words, two simplified SWU maps
       in lockstep with the exceptional case resolved by SEL, sqrt_ratio by
       one exponentiation with a 3-bit sliding window, the 3-isogeny without
       inversion, and the complete addition of the two points. For G1: the
       same steps over Fp from four words, sqrt_ratio by the exponent (p−3)/4
       and c2, and the 11-isogeny, leaving both images to hbv_g1
   * - hbv_g2
     - Cofactor clearing by the ψ method, affine conversion by one inversion,
       output or STORE as Q of a pair. Signature screen, decompression and
       subgroup check, with (−g1, signature) stored as pair 0. In the build
       without G1, the first-pass screen of trusted keys, and their curve
       check and STORE as P
   * - hbv_g1
     - Key screen of either format, decompression, subgroup check, tree
       aggregation of up to 128 keys, affine conversion, STORE as P of a pair.
       For HASH_G1, the sum of the two map images, cofactor clearing, affine
       conversion and the STORE of the result
   * - hbv_pair
     - Miller loop shared by up to 128 pairs with sparse line multiplication,
       final exponentiation and the test for one

The core runs three stages (pick a context, read the ROM, execute), so one
context advances at most every third cycle. A dual instruction is emitted twice,
the second time 24 registers and 4 flags further on, which is how the two SWU
maps run in lockstep in 48 registers. Exponent digit ROMs are generated
constant tables, committed with their generator.

Each unit's microcode is written as a listing (a function from address to
instruction) and turned into a table of 1,024 words when the design is
elaborated. The sequencer reads that table by the program counter, so no decode
logic or arithmetic on the counter sits in front of it, and the pairing listing
lives in a package of its own. The return stack has the depth of the unit's
deepest call path: none for hbv_map, 2 for hbv_pair, 4 for hbv_g2 and 8 for
hbv_g1, and an assertion checks that a call never finds it full.

Routines pass points in fixed registers. The map leaves Q0 + Q1 in homogeneous
coordinates (X : Y : Z) in register pairs 48, 50 and 52, and the G2 cofactor
routine reads it there. Signature decompression leaves (x, y, 1) in the same
registers for the subgroup check. The G1 map leaves its two images in
registers 0 to 2 and 24 to 26, where the G1 hash output reads them.

Inversion is exponentiation by p−2. Every addition that hostile input can
drive into an exceptional case uses complete formulas. A map image with Z = 0,
which only a point of the isogeny's kernel gives, leaves the map as the
infinity (0 : 1 : 0) that the complete addition expects. With the derived
constant table no SWU output lies in the kernel, because x³ + A'x + B' is not a
square in Fp2 at the kernel's x coordinate (−6 + 6i), and a map unit test
injects such a point to check the path. Both subgroup checks
fail when the ladder's final Z is zero.

Host side
---------

``hbv_csr`` holds the registers, the rings' pointers, the DST slots, the
constant-table staging, the error log and the interrupt. It fetches descriptors
and writes completions through ``hbv_dma``, and moves the completion tail only
after the write response of the entry. It fetches an entry when the interface
specification (Rings) allows, and passes the entry's first 16 bytes to
admission as soon as they arrive, so the checks decided from them (interface
specification, Status) do not wait for the rest.

``hbv_dma`` is the AXI4 master. It realigns reads so that every client receives
its bytes packed from the first byte, and issues a read burst only when the
client has credits for all of its beats, so the R channel never waits on a slow
consumer. An error response fails the job that issued the burst, and the rest
of the burst is drained. Each job has a read budget, and a request beyond it
fails the job with BAD_LENGTH.

``hbv_jobs`` admits descriptors, runs each opcode's phases, commits each job
once, and drains the context before reuse. Every admission gets a generation
number, and every load-buffer write, report and burst carries the context and
generation, so stale ones are dropped.

``hbv_parse`` checks every encoding byte by byte as beats arrive, before any
field work, and writes accepted coordinates to the load buffer. A fault is
decided from the bytes received so far, in the cycle after the beat that
brings its deciding byte, even when the rest of its 16-byte word has not
arrived. hbv_dma packs each read from its first byte and holds a partial line
until the next line arrives, so a parser read that starts inside a 16-byte line
first asks for the rest of that line alone. The parser also
encodes the result of HASH_G2 (four words, 192 bytes) or HASH_G1 (two words,
96 bytes) and writes it once the job's field work is done. A zero flag is kept
for each buffered result word as it is stored, and when every word of the job
is zero the result is written as the infinity encoding (first byte 0x40, every
other byte 0), because (0, 0) lies on neither curve.

The load buffer has a fixed slot plan. hbv_xmd writes slots 0 to 7 for
HASH_G2 and slots 0 to 3 for HASH_G1: slot 2i holds the first 32 bytes of the
i-th 64-byte chunk of the expanded message and slot 2i+1 the next 32, each as a raw big-endian integer. hbv_parse writes point
coordinates from slot 8 up, wrapping from 15 back to 8. A G1 affine key takes x
then y, and a G2 x coordinate takes x.c0 then x.c1. Every slot of a point
carries its sign and infinity bits. A LOAD clears its slot's valid bit.

The read budget of a job is its message length for HASH_G2 and HASH_G1, 96
bytes for CHECK_G1 (two readings of a 48-byte key whatever kfmt says), 192
bytes for CHECK_G2, 192 bytes plus twice the key table plus the message for VERIFY_FAST,
and 192 bytes plus n times (96 bytes, three times the key size and 4096 bytes)
for VERIFY_AGG, whose records and keys are read three times. A VERIFY_BATCH
of n records reads each key and each signature twice and each record five
times, so its budget is n times (twice the key size, 192 bytes, 160 bytes and
4096 bytes).

``hbv_xmd`` runs expand_message_xmd over SHA-256 with four streams through a
round pipeline four deep, one round per cycle in total. The zero-pad block
starts from a constant midstate. The start request sets the output length,
256 bytes for HASH_G2 and 128 bytes for HASH_G1, and a stream is granted only
when the context's load buffer has room for every output word (eight or
four). Jobs of both kinds share the streams.

Phases
------

.. list-table::
   :header-rows: 1

   * - Opcode
     - Phases
   * - HASH_G2
     - validate, xmd and map, g2 cofactor clearing and affine conversion,
       result write (192 bytes), commit after the last write response
   * - HASH_G1
     - validate, xmd (128 bytes) and the G1 map, g1 sum, cofactor clearing and
       affine conversion, result write (96 bytes), commit after the last write
       response
   * - CHECK_G1, CHECK_G2
     - first pass with screen, decompression, subgroup check
   * - VERIFY_FAST
     - first pass of the signature and every key (compressed keys screened for
       squareness, trusted keys checked on the curve), signature decompression,
       subgroup check and (−g1, signature) stored as pair 0, keys into the
       aggregate, affine conversion stored as P of pair 1, hash, cofactor
       clearing stored as Q of pair 1, pairing of 2 pairs, final
       exponentiation, test
   * - VERIFY_AGG
     - first pass of the signature and of every record with its key and
       length, signature into pair 0 as for VERIFY_FAST, every key checked
       (decompression and subgroup check, or the curve for trusted keys),
       pages taken, then per record its key stored as P and its message hashed
       and stored as Q of pair i + 1, multi-pairing of n + 1 pairs, final
       exponentiation, test
   * - VERIFY_BATCH
     - validate with NO_SEED after the constants check, first pass of every
       record with its key and then with its signature (both screened), pages
       taken with the signature sum set to (0 : 1 : 0) in the T words of pair 0,
       checks of every record (signature decompression and subgroup check
       stored as Q, then the key checked and stored as P of pair i + 1), then
       per record its scalar request, [r]σ added into the sum, [r]pk stored as
       P, its message hashed and stored as Q, the sum in affine form as Q of
       pair 0 with P = −g1, multi-pairing of n + 1 pairs, final
       exponentiation, test

A VERIFY_BATCH asks for the scalar of record i + 1 only after the G1 unit has
finished [r_i]pk_i, so neither sequencer's scalar register is written while it
still holds r_i. The scalar command of a row is complete when the DRBG takes
the request. A failed answer for the job's live generation commits NO_SEED at
once, and the flush withdraws anything the DRBG still holds for the context.

A malformed job therefore costs almost no multiplier slots. A VERIFY_AGG checks
every key before it takes pair-pool pages or hashes any message.

In the build without G1, the screen row of a VERIFY_AGG with trusted keys
runs on hbv_g2. Its routine makes the same check as the G1 unit's affine
screen, y² = x³ + 4 on the raw keys as they reach the load buffer, so an
off-curve or infinity key fails in the first pass, as in the default build.

The pairing of a VERIFY_FAST is budgeted at about 35,000 cycles for the Miller
loop of its 2 pairs and about 45,000 for the final exponentiation.

Hash to G1
----------

HASH_G1 hashes to G1 for the minimal-signature variant and reuses the field
unit, hbv_xmd and the G1 unit. Its descriptor is that of HASH_G2 with its own
opcode, and its phases follow HASH_G2's, so the result write, the point of no
return and the commit after the last write response are shared by both.

* hbv_xmd expands the message to 128 bytes (ℓ = 4) into slots 0 to 3, and
  waits for those four slots before it starts.
* hbv_map reduces two 64-byte chunks to u0 and u1 and runs both SWU maps over
  Fp in lockstep as dual instructions. sqrt_ratio for p ≡ 3 (mod 4) is one
  exponentiation by (p−3)/4 on the existing digit ROM, then a product by
  c2 = √(−Z). sgn0 is the parity of the canonical value, read from a product by
  raw one.
* The 11-isogeny runs in homogeneous Horner form on x = xn/xd. The four
  polynomials step together on the powers of xd, so each power is formed once
  and held in one register. An image whose denominator product is zero is a
  kernel point and is set to (0 : 1 : 0) by SEL.
* hbv_g1 adds the two images with complete formulas, clears the cofactor as
  P + [\|x\|]P with a homogeneous ladder over the digits of \|x\|, inverts Z by
  the exponent p−2 and STOREs x and y as out words 0 and 1.
* The result encoder writes 96 bytes. At infinity the inversion of Z = 0 gives
  x = y = 0, and the encoder writes the infinity encoding.

The G1 constants sit in entries 128 to 184 of the loaded table: A', B', Z, c2
and the 53 isogeny coefficients (12, 10, 16 and 15, the leading ones of the two
denominators implied). A written bit per loaded entry and the part record
taken at lock let a table that holds only the G2 part serve every job but
HASH_G1, which then ends NO_CONSTANTS. HASH_G1 runs in the default build and
in the build without pairing. The build without G1 refuses it at validation.

Batch verification
------------------

VERIFY_BATCH checks n independent records (key, message, signature) with one
multi-pairing. For fresh scalars r_i it tests

  ∏ e([r_i]pk_i, H(m_i)) · e(−g1, Σ [r_i]σ_i) = 1.

A bad signature passes only if the scalars cancel its fault, which needs a
guess of 63 random bits. We use the pair layout of VERIFY_AGG: pair 0 is the
signature pair and record i sits in pair i + 1, so n is at most 127.

* The checks run before any message is hashed. Every signature, and every
  compressed key, is decompressed and checked against its subgroup, and the
  affine points are stored in the Q and P words of their record's pair. Those
  words stay free until the record's own STOREs. Without this phase, a
  signature outside G2 in a late record would cost the hashing of the records
  before it.
* The signature sum is a homogeneous point on the twist, kept between records
  in the T words of pair 0, which the Miller loop fills only when it starts.
  It starts at (0 : 1 : 0). A sum at infinity ends the job INVALID, so no
  point at infinity enters the pairing.
* Each record starts with a scalar request to ``hbv_drbg``. The scalar is
  written into the scalar register of the record's context in the sequencers
  of ``hbv_g2`` and ``hbv_g1``. Each ladder waits for its valid bit, reads
  fixed windows of the scalar from the top, and clears the bit with the last
  window. The job table asks for the next record's scalar only after the G1
  routine of the current record is done, so no scalar is written into a
  register that is still valid and no ladder reads the previous record's
  scalar.
* A window offsets the operand index of a table of small multiples, so no
  branch waits on data. Every addition is complete, because a trusted affine
  key outside G1 can drive a partial sum to infinity. A scaled key at infinity
  ends the job INFINITY.

``hbv_drbg`` is Hash_DRBG over SHA-256 (seedlen 440). Its compression uses the
SHA-256 round module of ``hbv_xmd``. V and C are kept as 440-bit registers and
added over several cycles. Requests are served in arrival order, one generate
call of 64 bits each (three compressions). A flush withdraws a context's
pending request, and a result for a request withdrawn while its call ran is
dropped. The call still counts in the stream. While the DRBG is not
instantiated, every request is answered with a failure, so no job waits on it,
and the job ends NO_SEED. Commands from the registers take effect between two
generate calls. Every INSTANTIATE runs a known-answer test first, against a
constant in a generated package. UNINSTANTIATE is refused while any job is in
flight or being admitted, as the unlock of the constant table is. The DRBG
takes the command two cycles after the register block accepts it, and only then
clears INSTANTIATED, so the register block shows admission INSTANTIATED low
while an accepted UNINSTANTIATE is BUSY. A descriptor validated after the
acceptance then ends NO_SEED at validation and reads no memory.

The Legendre lane is provisioned for 256 symbols within 30,000 cycles, because
a batch of 127 records with compressed keys screens 254 points in its first
pass.

The batch figures we hold the design to, all measured by ``make perf-batch``
with 16 jobs of 8 records in flight (128 signatures, trusted affine keys,
distinct 32-byte messages, a 43-byte DST, memory ready half of the time):

* at most 30,000 cycles per verified signature,
* at most 75% of the cycles per signature of the same 128 signatures run as
  VERIFY_AGG jobs of one record, 16 in flight,
* good-signature throughput at most 10% lower with a malformed batch job after
  each good one.

Flow control and ordering
-------------------------

* Every path between units is valid/ready or credit-based, and nothing is
  dropped under back-pressure.
* A context has one owning microcode unit at a time.
* Completions are written in commit order.
* A full or stopped completion ring holds finished jobs in their contexts.
* The result write of a HASH_G2 starts only after its field work, and from that
  point an abort has no effect.

Floorplan
---------

In the layout, ``hbv_fmul`` is a hard macro in one corner of the core, and the
register-file macros of the operand store are placed around it by groups: the
two copies of each bank, the constant table, the load buffer and each column of
the pair store. Every path between ``hbv_fmul``, the scheduler and a group of
macros starts and ends at a register, and a path that would cross more than one
group passes a transport register placed by the group it serves. No register
drives the macros of two groups.

.. list-table::
   :header-rows: 1

   * - Path
     - Transport register
     - Copies
   * - Scheduler issue to the read enables and addresses
     - read address
     - one per bank copy, one per read port of the constant table, one for the
       load buffer, one per pair-store column
   * - Read mux to the lane inputs
     - lane request (``mul_req_i``, ``lin_req_i``)
     - one per lane
   * - Lane write-back to the banks
     - write enable, address and data
     - one per bank
   * - Lane write-back to the scheduler
     - context, destination and flag fields
     - one
   * - Store to the pair store
     - enable, slot, word, context, generation, 64 data bits
     - one per pair-store column

Each transport stage is one cycle, given by the constants ``XPORT_RD_ADDR``,
``XPORT_RD_DATA`` and ``XPORT_WR`` in ``hbv_pkg``. The operands reach a lane
``ORF_RD_LAT`` = 3 cycles after the issue, and a result reaches the banks and
the scheduler in the same cycle, ``MUL_WB_LAT`` = 28 or ``LIN_WB_LAT`` = 8
cycles after the issue. The scheduler's in-flight table, bypass and bank
reservation records are derived from these constants. The copies of one
transport register are equivalent, and a keep attribute stops synthesis from
merging them.

The transport registers would add two cycles to every dependent operation. The
read mux of each lane therefore takes a register source from the write-backs
that leave the lanes in that cycle, or from a copy of those of the previous
cycle kept beside the lanes, when they write it. These are the writes that
land in the bank in the ``ORF_FWD`` = 2 cycles after the read. The scheduler
releases a source for a lane up to that many cycles later than for the
Legendre operand and the pair store, which take no forward. A busy bit clears
3 cycles before its write lands, so a new writer of a register is granted as
early as before, and the old write lands long before the new one.

Two cases need care.

* A STORE of an ended job may still be in its transport register when its pages
  are released and granted to another job. Each pair-store column therefore
  checks the page owner and the generation in the cycle the write reaches its
  macros. The owner table of ``hbv_pair_pages`` and the generations of the job
  table reach the six column copies without a register, so these paths are
  timed as they stand.
* A flush in the cycle of a LOAD's issue clears the load-buffer slot before the
  read reaches it. The read is dropped in the transport register and the lane
  gets zero for the flushed context.

Source files
------------

Each unit sits in a folder of ``rtl/`` with its own file list. The four builds
are ``rtl/hbv_default.f``, ``rtl/hbv_no_pairing.f``, ``rtl/hbv_no_g1.f`` and
``rtl/hbv_layout.f``, which differ only in the ``hbv_cfg_t`` given to
``hbv_top`` and in whether ``hbv_g1`` and ``hbv_pair`` are compiled.

.. list-table::
   :header-rows: 1

   * - Folder
     - Unit
     - Parts
   * - ``pkg``
     - ``hbv_pkg``
     - Configuration, sizes, encodings and the types between units
   * - ``common``
     - ``hbv_fifo``, ``hbv_ram_1r1w``, ``hbv_rst_sync``, ``hbv_sha256_round``
     - Simulation model of the register-file macro in ``sim/``
   * - ``csr``
     - ``hbv_csr``
     - ``hbv_csr_ring`` (descriptor fetch and completion write),
       ``hbv_csr_dst`` (DST staging buffer and slots)
   * - ``dma``
     - ``hbv_dma``
     - ``hbv_dma_rd`` (one per read client), ``hbv_dma_wr``
   * - ``jobs``
     - ``hbv_jobs``
     - ``hbv_jobs_pkg`` (job kinds and phase table), ``hbv_jobs_admit``
       (descriptor checks, admission, read budget), ``hbv_jobs_events`` (row
       progress, failures, job end, abort match), ``hbv_jobs_output`` (command
       output registers), ``hbv_jobs_order`` (commit order, completion queue),
       ``hbv_jobs_arbiter``
   * - ``parse``
     - ``hbv_parse``
     - ``hbv_parse_engine`` (one parse command), ``hbv_parse_out`` (result
       encoder)
   * - ``xmd``
     - ``hbv_xmd``
     - ``hbv_xmd_stream`` (one of the four streams), ``hbv_xmd_dst`` (DST
       copies of the streams), with the round pipeline ``hbv_sha256_round``
   * - ``orf``
     - ``hbv_orf``
     - ``hbv_orf_read`` (operand reads of one lane), ``hbv_orf_const`` with
       the generated ``hbv_const_rom``, ``hbv_orf_lb``, ``hbv_orf_pair``
   * - ``sched``
     - ``hbv_sched``
     - ``hbv_sched_pkg`` (decode and slot expansion), ``hbv_sched_queue`` and
       ``hbv_sched_ready`` (one per context), ``hbv_sched_issue`` (arbiters,
       lane sequencers, Legendre and barrier issue, bank claims),
       ``hbv_sched_arbiter``, ``hbv_sched_seq``, ``hbv_sched_pending``
   * - ``fmul``
     - ``hbv_fmul``
     - ``hbv_fmul_mul`` with ``hbv_fmul_kara``, ``hbv_fmul_lin``,
       ``hbv_fmul_leg`` with ``hbv_fmul_jacobi``, ``hbv_fmul_add``
   * - ``seq``
     - ``hbv_seq_core``
     - ``hbv_seq_pkg`` (instruction format and listing helpers), the generated
       ``hbv_exp_rom_pkg``
   * - ``map``, ``g2``
     - ``hbv_map``, ``hbv_g2``
     - Listing inside the module
   * - ``g1``
     - ``hbv_g1``
     - ``hbv_g1_microcode_pkg`` (listing)
   * - ``pair``
     - ``hbv_pair``
     - ``hbv_pair_microcode_pkg`` (listing), ``hbv_pair_pages``
   * - ``drbg``
     - ``hbv_drbg``
     - the generated ``hbv_drbg_kat_pkg`` (known-answer values), with the
       round pipeline ``hbv_sha256_round``
   * - ``top``
     - ``hbv_top``
     -

The constant ROM, the exponent digit ROM and the DRBG's known-answer package are
written by ``rtl/orf/gen_const_rom.py``, ``rtl/seq/gen_exp_rom.py`` and
``rtl/drbg/gen_kat_pkg.py``, and the unit tests regenerate them and compare them
with the committed files.
