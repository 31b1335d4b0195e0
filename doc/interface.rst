Hodder-BLS interface specification
==================================

Hodder-BLS verifies BLS12-381 signatures for a host that posts descriptors to a
submission ring in its own memory. The block fetches each descriptor, runs the
job, writes any result to host memory and then writes a 16-byte completion to a
completion ring. Up to 16 jobs are in flight at once in the default build
(BUILD.CONTEXTS), and completions are written in the order in which the jobs
finish. Everything the host sees is described here. The internal design is in
the architecture document.

Ports
-----

The block has one clock domain and one reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, about 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released through a synchronizer
   * - ``s_axil_*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite register port (``awaddr awvalid awready wdata wstrb wvalid wready bresp bvalid bready araddr arvalid arready rdata rresp rvalid rready``)
   * - ``m_axi_*``
     - master
     - 128-bit data, 64-bit address, 4-bit ID
     - AXI4 memory port (``awid awaddr awlen awsize awburst awvalid awready wdata wstrb wlast wvalid wready bid bresp bvalid bready arid araddr arlen arsize arburst arvalid arready rid rdata rresp rlast rvalid rready``)
   * - ``irq_o``
     - out
     - 1
     - Level interrupt

The memory port issues INCR bursts of 16-byte beats (``awsize`` and ``arsize``
are 4). No burst crosses a 4 KiB boundary. At most 8 read and 4 write bursts
are outstanding. The block accepts read data and write responses in any order
across IDs and relies on AXI ordering only within one ID. It never lowers
``rready`` or ``bready`` while a burst it issued is outstanding.

Reset
-----

While ``rst_ni`` is low, and until the synchronizer releases the logic two
clock edges after ``rst_ni`` rises, the block accepts no transfer on any port:
``awready``, ``wready``, ``arready`` of the slave and ``rready``, ``bready`` of
the master are low, and ``awvalid``, ``wvalid``, ``arvalid``, ``bvalid`` and
``rvalid`` are low. A reset clears every register to the value in the register
map, every job, ring pointer, table and counter. Loaded constants and DST slots
are lost, so the host must load them again.

A register access in the first cycle after reset is released is legal and sees
the reset values.

The block forgets every burst it had outstanding at reset. The fabric on the
memory port must therefore be reset together with ``rst_ni``. Where that is not
possible, the host must first set ``CTRL.DRAIN`` and wait for
``STATUS.BUS_IDLE`` before it asserts ``rst_ni``. Read data or a write response
that arrives after a reset for a burst issued before it is outside this
specification.

Registers
---------

All registers are 32 bits wide. Reads of unmapped addresses return 0, and writes
to them or to read-only fields are ignored. Every access gets an OKAY response.
Byte strobes are ignored, so every write is a full-word write.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x48424C53
     - Identification
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] CONTEXTS, [8] HAS_PAIRING, [9] HAS_G1, [23:16] VERSION_MINOR, [31:24] VERSION_MAJOR
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE (fetch descriptors), [1] DRAIN (issue no new memory request)
   * - 0x00C
     - STATUS
     - RO
     - 0x11
     - [0] IDLE (no job in flight, no descriptor fetch or completion write under way), [1] SQ_STOPPED, [2] CQ_STOPPED, [3] CONST_LOCKED, [4] BUS_IDLE (no burst outstanding)
   * - 0x010, 0x014
     - SQ_BASE_LO, SQ_BASE_HI
     - RW
     - 0
     - Submission ring base, 64-byte aligned
   * - 0x018
     - SQ_HEAD
     - RO
     - 0
     - [7:0] next entry the block fetches
   * - 0x01C
     - SQ_TAIL
     - RW
     - 0
     - [7:0] host producer index (doorbell)
   * - 0x020, 0x024
     - CQ_BASE_LO, CQ_BASE_HI
     - RW
     - 0
     - Completion ring base, 16-byte aligned
   * - 0x028
     - CQ_TAIL
     - RO
     - 0
     - [7:0] next entry the block writes
   * - 0x02C
     - CQ_HEAD
     - RW
     - 0
     - [7:0] host consumer index
   * - 0x030
     - ABORT
     - WO
     - n/a
     - [7:0] TAG (tag of the jobs to abort)
   * - 0x034
     - RESTART
     - WO
     - n/a
     - [0] SQ (restart the submission queue), [1] CQ (restart the completion queue).
       A RESTART of a queue that is not stopped has no effect.
   * - 0x040
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] COMPLETION, [1] ERROR
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x048
     - IRQ_COALESCE
     - RW
     - 0x1
     - [7:0] COUNT (completion count threshold, 0 acts as 1), [31:16] TIMER (cycles, 0 is off)
   * - 0x050
     - STICKY
     - RW1C
     - 0
     - One bit per error event, see the error log
   * - 0x060
     - ERRLOG
     - RO, read pops
     - 0
     - [31] VALID, [30:24] CODE, [23:0] INFO
   * - 0x064
     - ERRLOG_COUNT
     - RO
     - 0
     - [4:0] entries held
   * - 0x080
     - CONST_CTRL
     - RW
     - 0
     - [0] LOCK, [1] G2_COMPLETE (RO), [2] G1_COMPLETE (RO)
   * - 0x084
     - CONST_INDEX
     - RW
     - 0
     - [7:0] table entry, 64 to 191
   * - 0x088
     - CONST_DATA
     - WO
     - n/a
     - Next 32 bits of the entry
   * - 0x090
     - DST_STAGE_LEN
     - RW
     - 0
     - [7:0] staged DST length, 1 to 255
   * - 0x094
     - DST_STAGE_DATA
     - WO
     - n/a
     - Next 4 DST bytes, little-endian
   * - 0x098
     - DST_COMMIT
     - WO
     - n/a
     - [2:0] slot to fill from the staging buffer
   * - 0x09C
     - DST_VALID
     - RO
     - 0
     - [7:0] committed slots
   * - 0x0C0 to 0x0DC
     - PERF_CYCLES, PERF_MUL_ISSUES, PERF_LIN_ISSUES, PERF_COMPLETIONS
     - RO
     - 0
     - 64-bit counters, low word first. Reading the low word latches the high word.
       PERF_CYCLES counts every clock cycle since reset.
   * - 0x100 to 0x12C
     - DRBG_SEED0 to DRBG_SEED11
     - WO, read as 0
     - 0
     - Seed material: entropy input in words 0 to 7, nonce in words 8 to 11
   * - 0x130
     - DRBG_CTRL
     - WO
     - n/a
     - [1:0] COMMAND: 1 INSTANTIATE, 2 RESEED, 3 UNINSTANTIATE (0 does nothing)
   * - 0x134
     - DRBG_STATUS
     - RO
     - 0
     - [0] INSTANTIATED, [1] BUSY, [2] RESEED_REQUIRED, [3] SELFTEST_FAILED, [27:16] SEED_WRITTEN (one bit per seed word)
   * - 0x138
     - DRBG_INTERVAL
     - RW
     - 0xFFFFFFFF
     - Generate calls allowed between reseeds, 1 to 2^32 − 1 (a write of 0 is ignored)

BUILD also gives the version of this specification that the block follows.
This is version 1.2, so BUILD.VERSION_MAJOR reads 1 and BUILD.VERSION_MINOR
reads 2. Bits 15 to 10 of BUILD read 0. Version 1.1 added HASH_G1, the G1 part
of the constant table and the infinity encoding of a hash result. Version 1.2
adds VERIFY_BATCH, the status NO_SEED and the DRBG registers. The DRBG registers
exist only in a build that has both the pairing and G1. In the other builds
they read 0 and ignore writes.

Rings
-----

The submission ring has 256 entries of 64 bytes and the completion ring 256
entries of 16 bytes. A ring is empty when its head equals its tail. The host
writes descriptors at ``SQ_TAIL`` and then advances ``SQ_TAIL``. It may keep at
most 255 descriptors outstanding. The block reads each descriptor once, so the
host may write a new descriptor into an entry once ``SQ_HEAD`` has passed it.
The block fetches a descriptor from ``SQ_HEAD`` when ``CTRL.ENABLE`` is set and
the submission queue is not stopped and admission holds no descriptor, and
advances ``SQ_HEAD`` once the descriptor has been read. So at most one
descriptor is being read or waits in admission for a free context. Descriptors
are admitted one at a time in ring order, and a descriptor is admitted or
rejected only after every descriptor ahead of it in the ring. A descriptor
rejected from its first 16 bytes (Status) may complete before ``SQ_HEAD``
passes it.

The block writes each completion at ``CQ_TAIL`` and advances ``CQ_TAIL`` only
after the write response of that entry. Either pointer (``SQ_HEAD`` or
``CQ_TAIL``) may move a few cycles after that transfer, and the delay is not
specified. The completion ring is full when ``CQ_TAIL + 1 == CQ_HEAD`` (modulo
256). While it is full, the block queues at most two completions of its own.
Jobs that finish after that keep their contexts and wait, so admission stops
once every context holds a finished job. A descriptor rejected at admission
takes no context. It waits in admission until its completion can be queued, and
admission stops behind it. While the ring is full, the block therefore takes at
most the number of contexts plus three descriptors beyond those whose
completions it has written.

Every descriptor that the block has read gets exactly one completion.

Descriptor
----------

All fields are little-endian. Reserved bytes are ignored. Every address in a
descriptor or a record may lie at any byte and may cross a 4 KiB boundary.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - opcode
     - 0x01 HASH_G2, 0x02 VERIFY_FAST, 0x03 VERIFY_AGG, 0x04 CHECK_G1, 0x05 CHECK_G2, 0x06 HASH_G1,
       0x07 VERIFY_BATCH
   * - 1
     - tag
     - Returned in the completion, used by ABORT
   * - 2
     - kfmt
     - Key format: 0 COMPRESSED (48 bytes), 1 AFFINE_TRUSTED (96 bytes)
   * - 3
     - dst_slot
     - Domain-separation tag slot, 0 to 7
   * - 4 to 5
     - count
     - Number of keys (VERIFY_FAST, 1 to 128), pairs (VERIFY_AGG, 1 to 127) or
       records (VERIFY_BATCH, 1 to 127)
   * - 6 to 7
     - msg_len
     - Message length in bytes, 0 to 4096
   * - 8 to 15
     - msg_addr
     - Message
   * - 16 to 23
     - key_addr
     - Key (CHECK_G1), key table (VERIFY_FAST), pair records (VERIFY_AGG) or batch
       records (VERIFY_BATCH)
   * - 24 to 31
     - sig_addr
     - Signature (CHECK_G2, VERIFY_FAST, VERIFY_AGG)
   * - 32 to 39
     - out_addr
     - Result (HASH_G2, HASH_G1)
   * - 40 to 63
     - reserved
     -

The keys of a key table follow each other with no gap. A VERIFY_AGG pair
record and a VERIFY_BATCH record are 32 bytes each, and the records of a job
follow each other with no gap.

Pair record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - key_addr
     - Key of the pair
   * - 8 to 15
     - msg_addr
     - Message of the pair
   * - 16 to 17
     - msg_len
     - Message length in bytes, 0 to 4096
   * - 18 to 31
     - reserved
     -

Batch record
~~~~~~~~~~~~

A VERIFY_BATCH record is a pair record that also points to its own signature.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - key_addr
     - Key of the record
   * - 8 to 15
     - msg_addr
     - Message of the record
   * - 16 to 17
     - msg_len
     - Message length in bytes, 0 to 4096
   * - 18 to 23
     - reserved
     -
   * - 24 to 31
     - sig_addr
     - Compressed signature of the record, 96 bytes

Completion
----------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - tag
     - Tag of the descriptor
   * - 1
     - status
     - Status code (see Status)
   * - 2 to 3
     - reserved
     - Zero
   * - 4
     - ring_index
     - Submission ring index of the descriptor
   * - 5 to 15
     - reserved
     - Zero

Operations
----------

Points use the BLS12-381 serialization with three flag bits in the top of the
first byte: C (bit 7, compressed), I (bit 6, infinity) and S (bit 5, sign of y).
A G2 x coordinate is written as x.c1 followed by x.c0, each 48 bytes
big-endian.

HASH_G2
  Hashes the message to G2 with the suite's simplified SWU map, 3-isogeny and
  cofactor clearing, using expand_message_xmd over SHA-256 and the DST of the
  slot. It writes the affine result as 192 bytes at ``out_addr``: x.c1, x.c0,
  y.c1, y.c0, 48 bytes each, big-endian, flag bits clear.
HASH_G1
  Hashes the message to G1 for the minimal-signature variant: expand_message_xmd
  over SHA-256 to 128 bytes with the DST of the slot, two field elements, the
  simplified SWU map onto the isogenous curve, the 11-isogeny, the sum of the
  two images and cofactor clearing by h_eff = 0xd201000000010001. It writes the
  affine result as 96 bytes at ``out_addr``: x then y, 48 bytes each,
  big-endian, flag bits clear. The descriptor fields are those of HASH_G2.

A hash whose result is the point at infinity writes the infinity encoding
instead of the coordinates: the first byte is 0x40 (I set) and every other byte
of the 96 or 192 is 0. The job completes with OK.
CHECK_G1
  Decompresses the 48-byte key at ``key_addr`` and checks that it lies in G1.
CHECK_G2
  Decompresses the 96-byte signature at ``sig_addr`` and checks that it lies in
  G2.
VERIFY_FAST
  Aggregates the ``count`` keys of the key table and checks
  e(aggregate key, H(msg)) = e(g1, signature).
VERIFY_AGG
  For ``count`` pair records, checks that the product of e(key_i, H(msg_i))
  equals e(g1, signature). A job of n records with n above 1 needs
  ⌈(n − 1) / 8⌉ of the 16 pages of the shared pair pool. It takes them only
  after every key has been checked, and pages are granted in the order jobs ask
  for them, all or nothing, so a job may wait there for older jobs to finish.
  A job that asks behind k others is granted its pages within (k + 1)(H + 1)
  cycles, where H is the longest time a job holds pages (its multi-pairing and
  final exponentiation).

VERIFY_BATCH
  Checks ``count`` independent records, each a signature over its own message
  by its own key, with one multi-pairing. For each record the block draws a
  fresh 64-bit scalar r_i from its DRBG and tests

    ∏ e([r_i]key_i, H(msg_i)) · e(−g1, Σ [r_i]signature_i) = 1.

  OK means that the equation holds. INVALID means that it fails, and does not
  say which record is bad. A batch with an invalid signature passes only if the
  scalars happen to cancel the fault, which needs a guess of 63 random bits.
  The scalars are used once and leave the block through no port. Each record's
  key, signature and message length are checked as for VERIFY_AGG, and every
  signature and compressed key is decompressed and checked against its
  subgroup before any message is hashed. A job of n records takes
  ⌈(n − 1) / 8⌉ pool pages, as VERIFY_AGG does, after the first reading of
  its records.

  The sum Σ [r_i]signature_i can be the point at infinity only when two
  scalars cancel a pair of signatures, and the job then ends INVALID. A scaled
  key [r_i]key_i at infinity, which only a trusted affine key outside G1 whose
  order divides r_i can give, ends the job with INFINITY. The DRBG must be
  instantiated when the job is admitted, or it completes with NO_SEED. A job
  whose scalar request finds the DRBG uninstantiated later (after an
  INSTANTIATE whose self-test failed) also completes with NO_SEED.

No point at infinity enters a pairing. An infinity key, an aggregate key at
infinity or an infinity signature ends a verify job with INFINITY before its
Miller loop starts.

The map's curve constants, Z and the isogeny coefficients are loaded by the host
(see Constant table). The block holds no published suite constants.

Status
------

The first error found decides the status. Checks run in the order of the table
for each input, and inputs are checked in the order signature, keys (or pair
records), message. Inputs are checked as their bytes arrive, so a job whose
inputs hold more than one fault may complete with the status of any of them.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Returned when
   * - 0
     - OK
     - The job finished and, for VERIFY, the signature verifies
   * - 1
     - INVALID
     - The signature does not verify, or the descriptor has an unknown opcode,
       an opcode that the build lacks, a reserved kfmt, or a count out of range
   * - 2
     - BAD_FLAGS
     - A flag combination that the format forbids: C clear in a compressed
       encoding, C or S set in an affine key, or I set with any other bit of
       the encoding set
   * - 3
     - X_OUT_OF_RANGE
     - A coordinate is p or above
   * - 4
     - NOT_ON_CURVE
     - x³ + b has no square root, or an affine key is not on the curve
   * - 5
     - NOT_IN_SUBGROUP
     - The point is on the curve but outside the prime-order subgroup
   * - 6
     - INFINITY
     - A key, the key aggregate or a signature is the point at infinity
   * - 7
     - BAD_LENGTH
     - A message is longer than 4096 bytes, or a read would exceed the job's
       byte budget
   * - 8
     - BAD_DST
     - The DST slot is above 7 or not committed
   * - 9
     - BUS_ERROR
     - A read or write of the job got SLVERR or DECERR
   * - 10
     - ABORTED
     - The host aborted the job
   * - 11
     - NO_CONSTANTS
     - The job uses the loaded constants and the table is unlocked, or the
       part of the table that the job uses is incomplete
   * - 12
     - NO_SEED
     - A VERIFY_BATCH found the DRBG not instantiated, at admission or at a
       scalar request

Descriptor fields are checked in the order of the table below, and only where
the opcode uses them. The opcode, kfmt, count and msg_len checks (INVALID and
BAD_LENGTH) are decided from the first 16 bytes of the entry as soon as they
arrive with an OKAY response. The rest (BAD_DST, NO_CONSTANTS, NO_SEED) are
checked at admission, once the whole entry has arrived. A count or kfmt out of
range gives INVALID. An opcode that the build lacks also gives INVALID, ahead
of every other field check. The build without the pairing lacks VERIFY_FAST,
VERIFY_AGG and VERIFY_BATCH. The build without G1 lacks CHECK_G1, VERIFY_FAST,
VERIFY_BATCH and HASH_G1, and it takes VERIFY_AGG only with AFFINE_TRUSTED
keys, so a VERIFY_AGG with COMPRESSED keys gives INVALID there.

.. list-table::
   :header-rows: 1

   * - Opcode
     - kfmt
     - count
     - msg_len (BAD_LENGTH)
     - dst_slot (BAD_DST)
     - constants locked (NO_CONSTANTS)
   * - HASH_G2, HASH_G1
     - no
     - no
     - at most 4096
     - yes
     - yes (HASH_G1: the G1 part)
   * - VERIFY_FAST
     - 0 or 1
     - 1 to 128
     - at most 4096
     - yes
     - yes
   * - VERIFY_AGG
     - 0 or 1
     - 1 to 127
     - no (each record's length is checked when it is read)
     - yes
     - yes
   * - VERIFY_BATCH
     - 0 or 1
     - 1 to 127
     - no (each record's length is checked when it is read)
     - yes
     - yes, then the DRBG instantiated (NO_SEED)
   * - CHECK_G1, CHECK_G2
     - no
     - no
     - no
     - no
     - no

A failed or aborted job writes no result memory. An encoding of the point at
infinity (I set and every other bit clear, with C as the format requires)
completes the job with INFINITY, whether it is a signature or a key, decided
from its bytes before any field work and on either reading of it. BAD_FLAGS,
X_OUT_OF_RANGE and BAD_LENGTH are reported within 1,000 cycles of the offending
byte's arrival, plus the completion write.

Abort
-----

Writing a tag to ABORT aborts every job in flight with that tag that has not
reached its point of no return. Such a job completes with ABORTED, and no later
error changes that. Only HASH_G2 and HASH_G1 have a point of no return, which a
job reaches when its field work has finished and the block starts the write of
its result. An ABORT reaches such a job only if its write (address and data) is
taken at least 10 cycles before the cycle in which the first AWVALID of the
result is asserted. When the job runs alone, the responses of all earlier
register writes have been taken and the event of each refused one among them has
reached the error log, this bound is exact, and an ABORT taken 10 or more cycles
ahead aborts the job. An ABORT taken later has no effect on the job,
which completes with OK or, if a write response is SLVERR or DECERR, with
BUS_ERROR.

A job that has finished and waits for space in the completion ring keeps its
status, and an abort does not reach it. An abort of a tag that matches no such
job logs ABORT_UNKNOWN_TAG and has no other effect. An abort also reaches a
descriptor that has been read whole and waits in admission for a free context,
which then completes with ABORTED. It does not reach a descriptor still being
read. The error-log entry of an abort may appear a few cycles after the write
response of ABORT. An abort and a completion of the same job in one cycle
resolve in favor of the completion.

A job whose read gets SLVERR or DECERR ends with BUS_ERROR two cycles after the
first such beat is accepted. An ABORT whose write response first becomes valid
before that cycle aborts the job instead. When the response first becomes valid
in that cycle, the job still ends with BUS_ERROR and the abort logs nothing. A
later response logs ABORT_UNKNOWN_TAG. Error responses are taken one per cycle.
When several jobs get them within a few cycles, a job can end later by one cycle
for each error taken ahead of its own.

Constant table
--------------

The constant table has 192 entries of 384 bits. Entries 0 to 63 are fixed.
Entries 64 to 191 are loaded by the host in Montgomery form (the value times
2^384 modulo p), each as twelve 32-bit writes to CONST_DATA after its index is
written to CONST_INDEX, least significant word first. An Fp2 value takes two entries, c0 at
the even index and c1 at the odd one. The loaded entries form two parts, the
G2 part (entries 64 to 99, used by HASH_G2, VERIFY_FAST and VERIFY_AGG) and the
G1 part (entries 128 to 184, used by HASH_G1). The other loaded entries are
reserved: they can be written and no job reads them.

.. list-table::
   :header-rows: 1

   * - Entries
     - Contents
   * - 64, 65
     - A' of the isogenous curve
   * - 66, 67
     - B' of the isogenous curve
   * - 68, 69
     - Z of the simplified SWU map
   * - 70 to 77
     - x numerator of the isogeny, k(1,0) to k(1,3)
   * - 78 to 81
     - x denominator, k(2,0) and k(2,1) (monic, degree 2)
   * - 82 to 89
     - y numerator, k(3,0) to k(3,3)
   * - 90 to 95
     - y denominator, k(4,0) to k(4,2) (monic, degree 3)
   * - 96 to 99
     - constants of sqrt_ratio derived from Z, c6 (96, 97) and c7 (98, 99)
   * - 100 to 127
     - reserved
   * - 128
     - A' of the G1 isogenous curve
   * - 129
     - B' of the G1 isogenous curve
   * - 130
     - Z of the G1 simplified SWU map
   * - 131
     - c2 = √(−Z) of sqrt_ratio
   * - 132 to 143
     - x numerator of the 11-isogeny, k(1,0) to k(1,11)
   * - 144 to 153
     - x denominator, k(2,0) to k(2,9) (monic, degree 10)
   * - 154 to 169
     - y numerator, k(3,0) to k(3,15)
   * - 170 to 184
     - y denominator, k(4,0) to k(4,14) (monic, degree 15)
   * - 185 to 191
     - reserved

The table is unlocked after reset. Writes to CONST_DATA are accepted only while
it is unlocked, and a refused write sets STICKY.CONST_WRITE_REFUSED. The twelfth
word of an entry below 64 or above 191 is refused in the same way, and a fixed
entry keeps its value. Writing 1 to CONST_CTRL.LOCK locks the table. Writing 0
unlocks it, which is refused (STICKY.UNLOCK_REFUSED) while a job is in flight
or a descriptor is being validated, or while a fetched descriptor waits for
admission. Here and in the refusals of a DST commit and an UNINSTANTIATE, a
descriptor counts as being validated from the cycle after the R handshake of
the first beat of its ring entry, and a rejected one counts until its
completion is queued. A write of 0 to an unlocked table changes nothing and is
never refused. An unlock and an admission in the same cycle resolve in favor
of the admission, so the unlock is refused.

Each loaded entry has a written bit. A reset and every accepted unlock of a
locked table clear all of them, and the accepted twelfth word of an entry sets
its bit. An entry whose index was written but whose twelfth word was not stays
unwritten. When the table is locked, CONST_CTRL.G2_COMPLETE records whether
every entry of the G2 part is written, and CONST_CTRL.G1_COMPLETE whether every
entry of the G1 part is written. Both read 0 while the table is unlocked. A job
that uses the loaded constants completes with NO_CONSTANTS if it is admitted
while the table is unlocked, or while the part it uses is incomplete. HASH_G2,
VERIFY_FAST and VERIFY_AGG use the G2 part and HASH_G1 the G1 part, so a table
locked with only the G2 part written serves every job but HASH_G1.

Domain-separation tags
----------------------

The host writes the length to DST_STAGE_LEN, the bytes to DST_STAGE_DATA and
then a slot number to DST_COMMIT, which copies the whole staging buffer into
the slot in one step. A write to DST_STAGE_LEN starts DST_STAGE_DATA again at
byte 0. The staged bytes remain after a commit, accepted or refused. A commit
is refused (STICKY.DST_COMMIT_REFUSED) while any job is in flight or being
validated, while a fetched descriptor waits for admission, or while the staged
length is 0. The write response of DST_COMMIT
returns once the copy is done, and no descriptor is admitted during the copy.
Bytes of a slot beyond its committed length are undefined.

DRBG
----

The scalars of VERIFY_BATCH come from Hash_DRBG of NIST SP 800-90A Rev. 1 over
SHA-256, with seedlen 440 bits and security strength 256 bits. It has no
prediction resistance, personalization string or additional input. The host
supplies the entropy input (32 bytes) and the nonce (16 bytes) through
DRBG_SEED0 to DRBG_SEED11. Byte k of the seed string is byte k mod 4 of word
k / 4, so DRBG_SEED0 bits 7 to 0 hold the first byte of the entropy input and
DRBG_SEED8 bits 7 to 0 the first byte of the nonce. A write sets the word's
written bit in DRBG_STATUS.SEED_WRITTEN.

A write to DRBG_CTRL gives a command, which is accepted or refused at once.

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted when
     - Effect
   * - INSTANTIATE
     - all 12 seed words written, not BUSY
     - The known-answer test, then Instantiate with the entropy input and nonce
   * - RESEED
     - the 8 entropy words written, INSTANTIATED, not BUSY
     - Reseed with the entropy input, RESEED_REQUIRED clear
   * - UNINSTANTIATE
     - not BUSY, no job in flight, no descriptor being validated or waiting for
       admission
     - V, C and the reseed counter cleared, INSTANTIATED and RESEED_REQUIRED clear

A refused command sets STICKY.DRBG_REFUSED and logs its command code. An
accepted command copies the seed words it uses and then clears all 12 words and
their written bits. A reset clears them too, and leaves the DRBG
uninstantiated. A command is BUSY from its acceptance until it has taken
effect. INSTANTIATE and RESEED are accepted while jobs run, and take effect
between two generate calls. A VERIFY_BATCH descriptor validated after an
UNINSTANTIATE has been accepted completes with NO_SEED.

Every INSTANTIATE first runs a known-answer test: Instantiate with a built-in
entropy input (the bytes 0x00 to 0x1F) and nonce (0x20 to 0x2F), then one
generate call, whose 256-bit Hashgen block must equal the value below. On a
mismatch the DRBG is left uninstantiated, DRBG_STATUS.SELFTEST_FAILED is set,
and the event is logged. SELFTEST_FAILED clears when a later INSTANTIATE passes
its test, or at reset.

  0x48f1bd755b6b0625155a440483340d86901795fb5f804e0e5e2720d8c1692912

A VERIFY_BATCH asks for one scalar at the start of each record. Requests are
served in arrival order, one generate call of 64 bits each: the Hashgen block
of V, then V = V + H(0x03 ‖ V) + C + reseed_counter. The scalar is the leftmost
64 bits of the block with bit 63 set. Before each call the reseed counter is
compared with DRBG_INTERVAL. When the counter is above the interval the DRBG
makes no call, sets RESEED_REQUIRED and logs the event once. Requests then wait
until a RESEED has taken effect. Such a job can be aborted as usual, and its
request is then withdrawn. While the DRBG is not instantiated, every waiting and
every new request is answered with a failure, and its job completes with
NO_SEED. A scalar that is drawn for a job that has meanwhile been aborted is
dropped, and the call still counts.

With no other request waiting and no command running, a scalar is ready within
2,000 cycles of its request.

Interrupt
---------

``irq_o`` is registered. It is high from the cycle after any bit of
IRQ_STATUS & IRQ_ENABLE is set until the cycle after none is.
IRQ_STATUS.COMPLETION is set when the completions written since it was last set
reach the count threshold, or when the timer has run for its number of cycles
since the first such completion. It may be set a few cycles after the write
response that completes its count. IRQ_STATUS.ERROR is set by every error-log
event.

Error log
---------

The error log holds 16 entries. Each event sets its STICKY bit and IRQ_STATUS.ERROR.
An event that finds the log full sets STICKY.ERRLOG_OVERFLOW and is not logged.

.. list-table::
   :header-rows: 1

   * - Code
     - STICKY bit
     - Event
     - Information
   * - 1
     - 0
     - UNLOCK_REFUSED
     - 0
   * - 2
     - 1
     - CONST_WRITE_REFUSED
     - entry index
   * - 3
     - 2
     - DST_COMMIT_REFUSED
     - slot
   * - 4
     - 3
     - SQ_FETCH_ERROR: the descriptor read got an error response. At the read's
       last beat SQ_HEAD stays, and the submission queue stops until
       RESTART[0]. A descriptor already rejected from its first 16 bytes
       (Status) keeps that one completion, and SQ_HEAD moves past it. A
       RESTART[0] whose write is taken before the cycle of that last beat has
       no effect on it, and the queue stops.
     - ring index
   * - 5
     - 4
     - CQ_WRITE_ERROR: the completion write got an error response. CQ_TAIL
       stays, and the completion queue stops until RESTART[1], which writes
       the same entry again. A RESTART[1] whose write is taken before the
       cycle of the error response has no effect on it, and the queue stops.
     - ring index
   * - 6
     - 5
     - ERRLOG_OVERFLOW (sticky only, not logged)
     -
   * - 7
     - 6
     - ABORT_UNKNOWN_TAG
     - tag
   * - 8
     - 7
     - DRBG_REFUSED
     - command
   * - 9
     - 8
     - DRBG_RESEED_REQUIRED: the reseed counter passed DRBG_INTERVAL
     - 0
   * - 10
     - 9
     - DRBG_SELFTEST_FAILED: the known-answer test of an INSTANTIATE failed
     - 0

The RESTART bounds of SQ_FETCH_ERROR and CQ_WRITE_ERROR hold when the
responses of all earlier register writes have been taken and the event of each
refused one among them has reached the error log.

Ordering rules
--------------

* Completions are written in commit order, not in submission order.
* A job's result bytes are in memory before its completion is written.
* The completion tail and the completion interrupt move only after the
  completion's own write response.
* Host memory read by a job may be read twice (once to check the encodings and
  once for the field work), and the pair records and keys of a VERIFY_AGG three
  times (a third time to check every key before the job takes pool pages).
  The records of a VERIFY_BATCH are read up to five times (with the key and
  with the signature in the first pass, with each again in the checks, and
  once more for the message). A host that
  changes memory while the job runs gets a status for one of the readings.
* Unlock against admission, DST commit against jobs, UNINSTANTIATE against
  jobs, and abort against commit resolve as stated in their sections.
* A DRBG command that takes effect while VERIFY_BATCH jobs run splits the
  sequence of generate calls at one call. Which call that is depends on timing,
  and the calls after it use the new state.
