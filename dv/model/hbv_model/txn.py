from dataclasses import dataclass, field as dc_field

from . import consts as cs
from . import consts_g1 as cg
from . import drbg as hd
from . import encoding as enc
from .curve import E2, G1, g1_aggregate_tree
from .encoding import DecodeError, Status
from .hash_to_curve import hash_to_g2
from .hash_to_g1 import hash_to_g1
from .pairing import verify_pairs

# ENCODINGS FROM THE PACKAGE

OPC_HASH_G2 = 0x01
OPC_VERIFY_FAST = 0x02
OPC_VERIFY_AGG = 0x03
OPC_CHECK_G1 = 0x04
OPC_CHECK_G2 = 0x05
OPC_HASH_G1 = 0x06
OPC_VERIFY_BATCH = 0x07

OPCODE_NAMES = {
    OPC_HASH_G2: "HASH_G2", OPC_VERIFY_FAST: "VERIFY_FAST", OPC_VERIFY_AGG: "VERIFY_AGG",
    OPC_CHECK_G1: "CHECK_G1", OPC_CHECK_G2: "CHECK_G2", OPC_HASH_G1: "HASH_G1",
    OPC_VERIFY_BATCH: "VERIFY_BATCH",
}

KFMT_COMPRESSED = 0
KFMT_AFFINE_TRUSTED = 1

DESC_BYTES = 64
CPL_BYTES = 16
PAIR_RECORD_BYTES = 32
MSG_MAX_BYTES = 4096
DST_SLOTS = 8
MAX_KEYS = 128
MAX_PAIRS = 127
G1_COMPRESSED_BYTES = 48
G1_AFFINE_BYTES = 96
G2_COMPRESSED_BYTES = 96
RESULT_BYTES = 192
RESULT_BYTES_G1 = 96
BEAT_BYTES = 16

# Opcodes of each build, and the key formats that its VERIFY_AGG takes. The build without
# G1 cannot decompress or aggregate keys, so it runs VERIFY_AGG on trusted affine keys only.
# VERIFY_BATCH and the DRBG need both the pairing and G1.
BUILDS = {
    "default": {OPC_HASH_G2, OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_CHECK_G1, OPC_CHECK_G2, OPC_HASH_G1,
                OPC_VERIFY_BATCH},
    "no_pairing": {OPC_HASH_G2, OPC_CHECK_G1, OPC_CHECK_G2, OPC_HASH_G1},
    "no_g1": {OPC_HASH_G2, OPC_VERIFY_AGG, OPC_CHECK_G2},
}
AGG_KEY_FORMATS = {
    "default": {KFMT_COMPRESSED, KFMT_AFFINE_TRUSTED},
    "no_pairing": set(),
    "no_g1": {KFMT_AFFINE_TRUSTED},
}

# Part of the loaded table that each opcode uses
PART_G2 = "G2"
PART_G1 = "G1"
CONST_PARTS = {
    PART_G2: range(cs.CONST_G2_FIRST, cs.CONST_G2_LAST + 1),
    PART_G1: range(cs.CONST_G1_FIRST, cs.CONST_G1_LAST + 1),
}
NEEDS_CONSTANTS = {OPC_HASH_G2: PART_G2, OPC_VERIFY_FAST: PART_G2, OPC_VERIFY_AGG: PART_G2, OPC_HASH_G1: PART_G1,
                   OPC_VERIFY_BATCH: PART_G2}
HASH_OPCODES = (OPC_HASH_G2, OPC_HASH_G1)

# CONSTANT TABLE STATE


@dataclass
class TableState:
    """Lock and written bits of the loaded table. written is the set of loaded entries whose
    twelfth word was accepted since the last unlock, or None for every entry."""

    locked: bool = True
    written: frozenset = None

    def part_complete(self, part):
        if not self.locked:
            return False
        if self.written is None:
            return True
        return all(index in self.written for index in CONST_PARTS[part])

    def __int__(self):
        return int(self.locked)


def table_state(consts_locked):
    """A TableState from one, or from a bool that means locked with every entry written."""
    if isinstance(consts_locked, TableState):
        return consts_locked
    return TableState(locked=bool(consts_locked))

# DESCRIPTORS AND RECORDS


@dataclass
class Descriptor:
    opcode: int
    tag: int = 0
    kfmt: int = 0
    dst_slot: int = 0
    count: int = 0
    msg_len: int = 0
    msg_addr: int = 0
    key_addr: int = 0
    sig_addr: int = 0
    out_addr: int = 0

    def pack(self):
        return (
            bytes([self.opcode, self.tag, self.kfmt, self.dst_slot])
            + self.count.to_bytes(2, "little")
            + self.msg_len.to_bytes(2, "little")
            + self.msg_addr.to_bytes(8, "little")
            + self.key_addr.to_bytes(8, "little")
            + self.sig_addr.to_bytes(8, "little")
            + self.out_addr.to_bytes(8, "little")
            + bytes(24)
        )

    @classmethod
    def unpack(cls, data):
        assert len(data) == DESC_BYTES
        word = lambda lo, hi: int.from_bytes(data[lo:hi], "little")
        return cls(
            opcode=data[0], tag=data[1], kfmt=data[2], dst_slot=data[3], count=word(4, 6),
            msg_len=word(6, 8), msg_addr=word(8, 16), key_addr=word(16, 24),
            sig_addr=word(24, 32), out_addr=word(32, 40),
        )


def pack_pair_record(key_addr, msg_addr, msg_len):
    return key_addr.to_bytes(8, "little") + msg_addr.to_bytes(8, "little") + msg_len.to_bytes(2, "little") + bytes(14)


def unpack_pair_record(data):
    return (
        int.from_bytes(data[0:8], "little"),
        int.from_bytes(data[8:16], "little"),
        int.from_bytes(data[16:18], "little"),
    )


def pack_batch_record(key_addr, msg_addr, msg_len, sig_addr):
    return pack_pair_record(key_addr, msg_addr, msg_len)[:24] + sig_addr.to_bytes(8, "little")


def unpack_batch_record(data):
    return unpack_pair_record(data) + (int.from_bytes(data[24:32], "little"),)


def pack_completion(tag, status, ring_index):
    return bytes([tag, status, 0, 0, ring_index]) + bytes(11)

# HOST MEMORY


class BusError(Exception):
    pass


class HostMemory:
    """Sparse byte memory. Unwritten bytes read as zero. Error ranges answer every beat that
    overlaps them with SLVERR (reads) or fail the write response (writes)."""

    def __init__(self):
        self.data = {}
        self.read_errors = []
        self.write_errors = []

    def write(self, addr, data):
        for offset, byte in enumerate(data):
            self.data[addr + offset] = byte

    def read(self, addr, length):
        if length and self._hits(self.read_errors, addr, length):
            raise BusError(f"read error at {addr:#x}")
        return bytes(self.data.get(addr + offset, 0) for offset in range(length))

    def check_write(self, addr, length):
        if self._hits(self.write_errors, addr, length):
            raise BusError(f"write error at {addr:#x}")

    @staticmethod
    def _hits(ranges, addr, length):
        first = addr // BEAT_BYTES
        last = (addr + length - 1) // BEAT_BYTES
        for start, size in ranges:
            if start // BEAT_BYTES <= last and (start + size - 1) // BEAT_BYTES >= first:
                return True
        return False

    @classmethod
    def from_regions(cls, regions):
        """A memory preloaded from a dict of start address to bytes."""
        memory = cls()
        for addr, data in regions.items():
            memory.write(addr, data)
        return memory

    def regions(self):
        """Contiguous written regions as (address, bytes)."""
        out = []
        for addr in sorted(self.data):
            if out and out[-1][0] + len(out[-1][1]) == addr:
                out[-1][1].append(self.data[addr])
            else:
                out.append((addr, bytearray([self.data[addr]])))
        return [(addr, bytes(data)) for addr, data in out]

# JOB MODEL


@dataclass
class Outcome:
    status: int
    writes: list = dc_field(default_factory=list)  # (address, bytes)
    reason: str = ""
    scalars_drawn: int = 0

    @property
    def status_name(self):
        return Status.NAMES[self.status]


class JobFailed(Exception):
    def __init__(self, status, reason=""):
        super().__init__(reason)
        self.status = status
        self.reason = reason


def _read(memory, addr, length):
    try:
        return memory.read(addr, length)
    except BusError as error:
        raise JobFailed(Status.BUS_ERROR, str(error)) from error


def _decode(function, *args):
    try:
        return function(*args)
    except DecodeError as error:
        raise JobFailed(error.status, str(error)) from error


def _validate(desc, dst_table, consts_locked, build, scalars=None):
    if desc.opcode not in BUILDS[build]:
        raise JobFailed(Status.INVALID, "opcode unknown or not in this build")
    verify = desc.opcode in (OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH)
    if verify and desc.kfmt not in (KFMT_COMPRESSED, KFMT_AFFINE_TRUSTED):
        raise JobFailed(Status.INVALID, "reserved key format")
    if desc.opcode == OPC_VERIFY_AGG and desc.kfmt not in AGG_KEY_FORMATS[build]:
        raise JobFailed(Status.INVALID, "key format not in this build")
    if desc.opcode == OPC_VERIFY_FAST and not 1 <= desc.count <= MAX_KEYS:
        raise JobFailed(Status.INVALID, "key count out of range")
    if desc.opcode == OPC_VERIFY_AGG and not 1 <= desc.count <= MAX_PAIRS:
        raise JobFailed(Status.INVALID, "pair count out of range")
    if desc.opcode == OPC_VERIFY_BATCH and not 1 <= desc.count <= MAX_PAIRS:
        raise JobFailed(Status.INVALID, "record count out of range")
    if desc.opcode in (OPC_HASH_G2, OPC_VERIFY_FAST, OPC_HASH_G1) and desc.msg_len > MSG_MAX_BYTES:
        raise JobFailed(Status.BAD_LENGTH, "message longer than 4096 bytes")
    if desc.opcode in NEEDS_CONSTANTS:
        if desc.dst_slot >= DST_SLOTS or desc.dst_slot not in dst_table:
            raise JobFailed(Status.BAD_DST, "DST slot above 7 or not committed")
        state = table_state(consts_locked)
        if not state.locked:
            raise JobFailed(Status.NO_CONSTANTS, "constant table unlocked")
        part = NEEDS_CONSTANTS[desc.opcode]
        if not state.part_complete(part):
            raise JobFailed(Status.NO_CONSTANTS, f"{part} part of the constant table incomplete")
    if desc.opcode == OPC_VERIFY_BATCH and not scalars.instantiated:
        raise JobFailed(Status.NO_SEED, "DRBG not instantiated at admission")


def _key_bytes(kfmt):
    return G1_AFFINE_BYTES if kfmt == KFMT_AFFINE_TRUSTED else G1_COMPRESSED_BYTES


def _signature(desc, memory):
    data = _read(memory, desc.sig_addr, G2_COMPRESSED_BYTES)
    return _decode(enc.decode_g2_signature, data)


def _key(memory, addr, kfmt):
    data = _read(memory, addr, _key_bytes(kfmt))
    return _decode(enc.decode_g1_key, data, kfmt == KFMT_AFFINE_TRUSTED)


class ScalarStream:
    """Scalars of the generate calls in order, from a HashDrbg, a list of scalars or None (the
    DRBG not instantiated). drawn counts the calls that the job made."""

    def __init__(self, source):
        self.source = source
        self.drawn = 0

    @property
    def instantiated(self):
        if isinstance(self.source, hd.HashDrbg):
            return self.source.instantiated
        return self.source is not None

    def next(self):
        if isinstance(self.source, hd.HashDrbg):
            if not self.source.instantiated:
                raise JobFailed(Status.NO_SEED, "DRBG not instantiated at a scalar request")
            scalar = self.source.generate_scalar()
        else:
            if self.drawn >= len(self.source):
                raise JobFailed(Status.NO_SEED, "scalar list ran out")
            scalar = self.source[self.drawn]
        self.drawn += 1
        return scalar


def _batch_input(data_reader, deferred, record):
    """Pass 1 of one encoding. A point outside its subgroup is only found by the checks that
    follow pass 1, so that status is kept for them and the point taken as parsed."""
    try:
        return data_reader()
    except DecodeError as error:
        if error.status != Status.NOT_IN_SUBGROUP:
            raise JobFailed(error.status, f"record {record}: {error}") from error
        deferred.append((record, error))
        return None


def _run_batch(desc, memory, dst_table, table, scalars):
    dst = dst_table[desc.dst_slot]
    trusted = desc.kfmt == KFMT_AFFINE_TRUSTED
    records = []

    # first reading: records with their keys, then with their signatures
    key_faults = []
    keys = []
    for k in range(desc.count):
        record = unpack_batch_record(_read(memory, desc.key_addr + PAIR_RECORD_BYTES * k, PAIR_RECORD_BYTES))
        records.append(record)
        # a record's length is checked as the record is read, before its key
        if record[2] > MSG_MAX_BYTES:
            raise JobFailed(Status.BAD_LENGTH, f"record {k}: message longer than 4096 bytes")
        data = _read(memory, record[0], _key_bytes(desc.kfmt))
        keys.append(_batch_input(lambda: enc.decode_g1_key(data, trusted), key_faults, k))
    sig_faults = []
    signatures = []
    for k in range(desc.count):
        record = unpack_batch_record(_read(memory, desc.key_addr + PAIR_RECORD_BYTES * k, PAIR_RECORD_BYTES))
        data = _read(memory, record[3], G2_COMPRESSED_BYTES)
        signatures.append(_batch_input(lambda: enc.decode_g2_signature(data), sig_faults, k))

    # checks: signature then key of each record
    faults = [(record, 0, error) for record, error in sig_faults] + [(record, 1, error) for record, error in key_faults]
    if faults:
        record, _, error = min(faults, key=lambda fault: fault[:2])
        raise JobFailed(error.status, f"record {record}: {error}")

    # per record: scalar, scaled signature and key, message
    pairs = []
    total = None
    for k, (key, signature, (_, msg_addr, msg_len, _)) in enumerate(zip(keys, signatures, records)):
        scalar = scalars.next()
        total = E2.add(total, E2.mul(signature, scalar))
        scaled_key = G1.mul(key, scalar)
        if scaled_key is None:
            raise JobFailed(Status.INFINITY, f"record {k}: scaled key is the point at infinity")
        pairs.append((scaled_key, hash_to_g2(_read(memory, msg_addr, msg_len), dst, table)))

    if total is None:
        raise JobFailed(Status.INVALID, "signature sum is the point at infinity")
    if not verify_pairs(pairs, total):
        raise JobFailed(Status.INVALID, "batch does not verify")
    return []


def _run(desc, memory, dst_table, table, g1_table, scalars=None):
    if desc.opcode == OPC_VERIFY_BATCH:
        return _run_batch(desc, memory, dst_table, table, scalars)

    if desc.opcode in HASH_OPCODES:
        msg = _read(memory, desc.msg_addr, desc.msg_len)
        dst = dst_table[desc.dst_slot]
        # At infinity both encoders give 0x40 followed by zeros.
        if desc.opcode == OPC_HASH_G2:
            result = enc.g2_uncompressed(hash_to_g2(msg, dst, table))
        else:
            result = enc.g1_uncompressed(hash_to_g1(msg, dst, g1_table))
        try:
            memory.check_write(desc.out_addr, len(result))
        except BusError as error:
            raise JobFailed(Status.BUS_ERROR, str(error)) from error
        return [(desc.out_addr, result)]

    if desc.opcode == OPC_CHECK_G1:
        _key(memory, desc.key_addr, KFMT_COMPRESSED)
        return []

    if desc.opcode == OPC_CHECK_G2:
        _signature(desc, memory)
        return []

    signature = _signature(desc, memory)
    dst = dst_table[desc.dst_slot]

    if desc.opcode == OPC_VERIFY_FAST:
        size = _key_bytes(desc.kfmt)
        keys = [_key(memory, desc.key_addr + size * k, desc.kfmt) for k in range(desc.count)]
        aggregate = g1_aggregate_tree(keys)
        assert aggregate == G1.sum(keys)
        if aggregate is None:
            raise JobFailed(Status.INFINITY, "key aggregate is the point at infinity")
        msg = _read(memory, desc.msg_addr, desc.msg_len)
        pairs = [(aggregate, hash_to_g2(msg, dst, table))]
    else:
        records = []
        for k in range(desc.count):
            key_addr, msg_addr, msg_len = unpack_pair_record(
                _read(memory, desc.key_addr + PAIR_RECORD_BYTES * k, PAIR_RECORD_BYTES))
            if msg_len > MSG_MAX_BYTES:
                raise JobFailed(Status.BAD_LENGTH, f"pair {k} message longer than 4096 bytes")
            records.append((_key(memory, key_addr, desc.kfmt), msg_addr, msg_len))
        pairs = []
        for key, msg_addr, msg_len in records:
            pairs.append((key, hash_to_g2(_read(memory, msg_addr, msg_len), dst, table)))

    if not verify_pairs(pairs, signature):
        raise JobFailed(Status.INVALID, "signature does not verify")
    return []


def loaded_tables(table=None, g1_table=None):
    """The G2 and G1 constants. table may also be a dict of loaded entries (index to Montgomery
    value, as in the loaded table file), which then gives both parts."""
    if isinstance(table, dict):
        return cs.LoadedConstants.from_entries(table), g1_table or cg.G1Constants.from_entries(table)
    return table or cs.derive(), g1_table or cg.derive()


def run_job(desc, memory, dst_table, consts_locked=True, table=None, build="default", g1_table=None, scalars=None):
    """Completion status and result writes of one descriptor (bytes or Descriptor).

    consts_locked is a bool (locked with every entry written, or unlocked) or a TableState.
    scalars serves VERIFY_BATCH: a HashDrbg, whose generate calls the job makes, a list of the
    scalars of its calls, or None for a DRBG that is not instantiated. The outcome's scalars_drawn
    counts the calls.
    """
    if isinstance(desc, (bytes, bytearray)):
        desc = Descriptor.unpack(bytes(desc))
    if isinstance(memory, dict):
        memory = HostMemory.from_regions(memory)
    table, g1_table = loaded_tables(table, g1_table)
    stream = ScalarStream(scalars)
    try:
        _validate(desc, dst_table, consts_locked, build, stream)
        writes = _run(desc, memory, dst_table, table, g1_table, stream)
    except JobFailed as failure:
        return Outcome(failure.status, [], failure.reason, stream.drawn)
    return Outcome(Status.OK, writes, "", stream.drawn)


def run_job_rewritten(desc, before, after, dst_table, consts_locked=True, table=None, build="default",
                      g1_table=None):
    """Statuses allowed for a job whose inputs the host rewrites between two readings. Either
    reading may decide, but an infinity encoding in either reading of an input completes the job
    with INFINITY. Returns the statuses as a sorted list, one entry when the outcome is fixed."""
    outcomes = [run_job(desc, memory, dst_table, consts_locked, table, build, g1_table) for memory in (before, after)]
    statuses = {outcome.status for outcome in outcomes}
    # A decode failure names its status first, which tells an infinity encoding from an aggregate
    # that sums to infinity.
    if any(outcome.reason.startswith(f"{Status.NAMES[Status.INFINITY]}:") for outcome in outcomes):
        return [Status.INFINITY]
    return sorted(statuses)
