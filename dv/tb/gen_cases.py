import argparse
import collections
import dataclasses
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from hbv_model import cases as cs  # noqa: E402
from hbv_model import consts  # noqa: E402
from hbv_model import corners as cn  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import field as fd  # noqa: E402
from hbv_model import hash_to_curve as h2c  # noqa: E402
from hbv_model import txn  # noqa: E402
from hbv_model.curve import E2, G1, G1_GEN  # noqa: E402
from hbv_model.encoding import Status  # noqa: E402
from hbv_model.field import P, R_ORDER  # noqa: E402

FILLER_OPCODE = 0x00


def point_check(cases, name, opcode, data, **fields):
    """A CHECK_G2 with data as its signature, or a CHECK_G1 with data as its key."""
    case = cases.new(name, opcode, **fields)
    if opcode == txn.OPC_CHECK_G2:
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
    else:
        case.desc.key_addr = case.put(cs.KEY_OFFSET, data)
    return case


def valid_encoding(cases, opcode):
    """A signature that passes CHECK_G2, or a key that passes CHECK_G1."""
    if opcode == txn.OPC_CHECK_G2:
        return cases.valid_signature()
    return enc.g1_compress(G1.mul(G1_GEN, cases.secret()))


def hash_cases(cases):
    cases.close(*cases.hash_job("hash_one"))
    for length in (0, 1, 32, 4096):
        cases.close(*cases.hash_job(f"hash_len_{length}", msg_len=length))
    for slot in (0, 2, 5):
        cases.close(*cases.hash_job(f"hash_dst_slot_{slot}", dst_slot=slot))
    for k in range(16):
        cases.close(*cases.hash_job(f"hash_flight_{k}"))

    # Result split at a 4 KiB boundary, the upper half refused
    case, _ = cases.hash_job("hash_split_4k")
    case.desc.out_addr = case.base + 0x3000 - txn.RESULT_BYTES // 2
    case.memory.write_errors.append((case.base + 0x3000, txn.RESULT_BYTES // 2))
    cases.close(case, Status.BUS_ERROR)
    case, _ = cases.hash_job("hash_msg_read_error", msg_len=100)
    case.memory.read_errors.append((case.desc.msg_addr + 96, 4))
    cases.close(case, Status.BUS_ERROR)

    # Abort targets, one per phase
    for phase in ("queued", "read", "field", "late_field", "write", "neighbour"):
        length = 4096 if phase == "read" else 32
        cases.close(*cases.hash_job(f"hash_abort_{phase}", msg_len=length))


def validate_cases(cases):
    for opcode in (0x00, 0x07, 0x80, 0xFF):
        cases.close(cases.new(f"opcode_{opcode:02x}", opcode, msg_len=32), Status.INVALID)
    secret = [cases.secret()]
    for name, kfmt, count in (("fast_kfmt_2", 2, 1), ("fast_kfmt_ff", 0xFF, 1), ("fast_count_0", 0, 0),
                              ("fast_count_129", 0, 129), ("fast_kfmt_2_count_0", 2, 0)):
        case = cases.verify_fast(name, secret)
        case.desc.kfmt = kfmt
        case.desc.count = count
        cases.close(case, Status.INVALID)
    for name, count in (("agg_count_0", 0), ("agg_count_128", 128)):
        case = cases.verify_agg(name, 1)
        case.desc.count = count
        cases.close(case, Status.INVALID)
    cases.close(*cases.hash_job("hash_len_4097", msg_len=4097, expected=Status.BAD_LENGTH))
    cases.close(*cases.hash_job("hash_len_65535", msg_len=0xFFFF, expected=Status.BAD_LENGTH))
    cases.close(*cases.hash_job("hash_dst_uncommitted", dst_slot=cs.DST_UNCOMMITTED, expected=Status.BAD_DST))
    cases.close(*cases.hash_job("hash_dst_slot_9", dst_slot=9, expected=Status.BAD_DST))
    cases.close(*cases.hash_job("hash_len_4097_bad_dst", msg_len=4097, dst_slot=9, expected=Status.BAD_LENGTH))
    case = cases.new("opcode_07_len_4097", 0x07, msg_len=4097, dst_slot=9)
    cases.close(case, Status.INVALID)
    cases.close(*cases.hash_job("hash_ok"))


def unlocked_cases(cases):
    cases.close(*cases.hash_job("hash_unlocked", expected=Status.NO_CONSTANTS))
    cases.close(*cases.hash_job("hash_unlocked_bad_dst", dst_slot=cs.DST_UNCOMMITTED, expected=Status.BAD_DST))
    cases.close(*cases.hash_job("hash_unlocked_len_4097", msg_len=4097, expected=Status.BAD_LENGTH))
    cases.close(cases.verify_fast("fast_unlocked", [cases.secret()]), Status.NO_CONSTANTS)
    cases.close(cases.verify_agg("agg_unlocked", 1), Status.NO_CONSTANTS)


def filler_cases(cases, count):
    for k in range(count):
        cases.close(cases.new(f"filler_{k}", FILLER_OPCODE), Status.INVALID)

    # jobs with field work that finish while the completion ring is full
    for k in range(22):
        case = cases.new(f"ring_check_g2_{k}", txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, cases.valid_signature())
        cases.close(case, Status.OK)


def no_pairing_cases(cases):
    cases.close(*cases.hash_job("hash"))
    cases.close(cases.verify_fast("fast", [cases.secret()]), Status.INVALID)
    cases.close(cases.verify_agg("agg", 1), Status.INVALID)
    build_check_cases(cases)
    hash_g1(cases, "hash_g1")
    hash_g1(cases, "hash_g1_dst_uncommitted", Status.BAD_DST, dst_slot=cs.DST_UNCOMMITTED)


def build_check_cases(cases):
    case = cases.new("check_g1", txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(cs.KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    cases.close(case)
    case = cases.new("check_g2", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, cases.valid_signature())
    cases.close(case)


def no_g1_cases(cases):
    cases.close(*cases.hash_job("hash"))
    build_check_cases(cases)
    cases.close(cases.verify_fast("fast", [cases.secret()]))
    cases.close(cases.verify_fast("fast_affine", [cases.secret()], kfmt=txn.KFMT_AFFINE_TRUSTED))
    cases.close(cases.verify_agg("agg", 2))
    cases.close(cases.verify_agg("agg_affine", 2, kfmt=txn.KFMT_AFFINE_TRUSTED))

    # the missing opcode is refused ahead of the length, DST and constant checks
    hash_g1(cases, "hash_g1", Status.INVALID)
    hash_g1(cases, "hash_g1_dst_uncommitted", Status.INVALID, dst_slot=cs.DST_UNCOMMITTED)
    hash_g1(cases, "hash_g1_len_4097", Status.INVALID, msg_len=4097)


# HASH_G1

def _g1_add(p1, p2):
    """Affine sum on y^2 = x^3 + 4, None for the point at infinity."""
    if p1 is None:
        return p2
    if p2 is None:
        return p1
    (x1, y1), (x2, y2) = p1, p2
    if x1 == x2:
        if (y1 + y2) % P == 0:
            return None
        slope = 3 * x1 * x1 * pow(2 * y1, -1, P) % P
    else:
        slope = (y2 - y1) * pow(x2 - x1, -1, P) % P
    x3 = (slope * slope - x1 - x2) % P
    return x3, (slope * (x1 - x3) - y1) % P


def _g1_mul(point, k):
    result = None
    for bit in bin(k)[2:]:
        result = _g1_add(result, result)
        if bit == "1":
            result = _g1_add(result, point)
    return result


def check_hash_g1_result(case):
    """The model's result of an OK HASH_G1 is a point of E1 of order r, checked here with
    arithmetic of its own. No message reaches infinity, so the infinity encoding fails too."""
    if case.outcome.status != Status.OK:
        return
    (addr, data), = case.outcome.writes
    assert addr == case.desc.out_addr and len(data) == txn.RESULT_BYTES_G1, case.name
    assert data[0] & enc.FLAG_MASK == 0, f"case {case.name}: flag bits set in the result"
    x = int.from_bytes(data[:48], "big")
    y = int.from_bytes(data[48:], "big")
    assert x < P and y < P, f"case {case.name}: coordinate not below p"
    assert (y * y - x * x * x - 4) % P == 0, f"case {case.name}: result not on E1"
    assert _g1_mul((x, y), R_ORDER) is None, f"case {case.name}: result not annihilated by r"


def hash_g1(cases, name, expected=Status.OK, out_shift=None, write_error=None, read_error=None, **options):
    """A HASH_G1 job closed against the model. out_shift moves the result to that distance
    below a 4 KiB boundary, and the error windows are offsets from the result or message."""
    case, _ = cs.hash_g1_job(cases, name, **options)
    if out_shift is not None:
        case.desc.out_addr = case.base + 0x3000 - out_shift
    if write_error is not None:
        case.memory.write_errors.append((case.desc.out_addr + write_error[0], write_error[1]))
    if read_error is not None:
        case.memory.read_errors.append((case.desc.msg_addr + read_error[0], read_error[1]))
    cases.close(case, expected)
    check_hash_g1_result(case)
    return case


@dataclasses.dataclass
class ReservedDescriptor(txn.Descriptor):
    """A descriptor whose reserved bytes are given."""
    reserved: bytes = bytes(24)

    def pack(self):
        return super().pack()[:40] + self.reserved


def hash_g1_unused_fields(cases, name):
    """A HASH_G1 with a reserved kfmt, a count out of range, key and signature addresses in read
    error windows and nonzero reserved bytes, none of which the command uses."""
    case, _ = cs.hash_g1_job(cases, name)
    case.desc = ReservedDescriptor(**dataclasses.asdict(case.desc), reserved=bytes(range(0xA0, 0xB8)))
    case.desc.kfmt = 0xFF
    case.desc.count = 0xFFFF
    case.desc.key_addr = case.base + cs.KEY_OFFSET
    case.desc.sig_addr = case.base + cs.SIG_OFFSET
    case.memory.read_errors.append((case.desc.key_addr, txn.G1_AFFINE_BYTES))
    case.memory.read_errors.append((case.desc.sig_addr, txn.G2_COMPRESSED_BYTES))
    cases.close(case)
    check_hash_g1_result(case)
    return case


G1_DST_SLOTS = sorted(cs.DST_TABLE)


def hash_g1_cases(cases):
    rng = cases.rng
    half = txn.RESULT_BYTES_G1 // 2

    # figures, lengths, DSTs of 1 and 255 bytes, random messages
    hash_g1(cases, "g1_idle_32")
    for length in (0, 1, 32, 4096):
        hash_g1(cases, f"g1_len_{length}", msg_len=length)
    assert len(cs.DST_TABLE[0]) == 1 and len(cs.DST_TABLE[2]) == 255
    hash_g1(cases, "g1_dst_1", dst_slot=0)
    hash_g1(cases, "g1_dst_255", dst_slot=2)
    hash_g1(cases, "g1_dst_slot_5", dst_slot=5)
    hash_g1(cases, "g1_unaligned_msg", msg_len=33, msg_shift=3)
    for k in range(8):
        length = rng.randrange(257, 4097) if k % 4 == 3 else rng.randrange(257)
        hash_g1(cases, f"g1_random_{k}", msg_len=length, dst_slot=rng.choice(G1_DST_SLOTS))

    # admission, bus errors, the result across 4 KiB
    hash_g1(cases, "g1_reject_len_4097", Status.BAD_LENGTH, msg_len=4097)
    hash_g1(cases, "g1_reject_len_65535", Status.BAD_LENGTH, msg_len=0xFFFF)
    hash_g1(cases, "g1_reject_dst_uncommitted", Status.BAD_DST, dst_slot=cs.DST_UNCOMMITTED)
    hash_g1(cases, "g1_reject_dst_slot_9", Status.BAD_DST, dst_slot=9)
    hash_g1(cases, "g1_reject_len_4097_dst_slot_9", Status.BAD_LENGTH, msg_len=4097, dst_slot=9)
    hash_g1(cases, "g1_msg_read_error", Status.BUS_ERROR, msg_len=100, read_error=(96, 4))
    hash_g1(cases, "g1_split_4k", out_shift=half)
    hash_g1(cases, "g1_split_4k_write_error", Status.BUS_ERROR, out_shift=half, write_error=(half, half))

    # abort targets and their neighbours, then the jobs cut by a reset
    for phase in ("queued", "xmd", "map", "cofactor", "affine", "write", "neighbour"):
        hash_g1(cases, f"g1_abort_{phase}", msg_len=4096 if phase == "xmd" else 32)
    for k in range(3):
        hash_g1(cases, f"g1_neighbour_{k}", msg_len=rng.randrange(129))
    for k in range(4):
        hash_g1(cases, f"g1_reset_{k}", msg_len=rng.randrange(129))
    hash_g1(cases, "g1_after_reset")

    # write errors on the first part of a split result and on one beat of a whole one
    hash_g1(cases, "g1_first_part_write_error", Status.BUS_ERROR, out_shift=half, write_error=(0, half))
    hash_g1(cases, "g1_beat_write_error", Status.BUS_ERROR, write_error=(2 * txn.BEAT_BYTES, txn.BEAT_BYTES))
    hash_g1_unused_fields(cases, "g1_unused_fields")


def hash_g1_mix_cases(cases):
    rng = cases.rng
    cases.close(cases.verify_fast("mix_fast", [cases.secret() for _ in range(2)]), Status.OK)
    cases.close(*cases.hash_job("mix_hash_g2_0"))
    for k in range(16):
        hash_g1(cases, f"g1_flight_{k}", msg_len=rng.choice((0, 1, 32, 64, 100, 200)),
                dst_slot=rng.choice(G1_DST_SLOTS))
    cases.close(*cases.hash_job("mix_hash_g2_1", msg_len=100))


# Table settings of the part cases. Each group loads ranges of the table file, leaves one entry
# a word short, fills ranges with a pattern of the testbench, optionally resets the block after
# loading and locking the whole table, and writes lock to CONST_CTRL. The testbench runs the cases
# of a group together.
TABLE_AT = {}
WHOLE_TABLE = ((consts.CONST_LOADED_BASE, 191),)
G2_PART = ((consts.CONST_G2_FIRST, consts.CONST_G2_LAST),)
BOTH_PARTS = G2_PART + ((consts.CONST_G1_FIRST, consts.CONST_G1_LAST),)
RESERVED = ((consts.CONST_G2_LAST + 1, consts.CONST_G1_FIRST - 1), (consts.CONST_G1_LAST + 1, 191))
TableGroup = collections.namedtuple("TableGroup", "name ranges short lock reset fill", defaults=(0, 1, False, ()))
TABLE_GROUPS = (
    TableGroup("unlocked", WHOLE_TABLE, lock=0),
    TableGroup("g2_part", ((consts.CONST_LOADED_BASE, 127),)),
    TableGroup("g1_part", ((128, 191),)),
    TableGroup("g1_short_last", WHOLE_TABLE, consts.CONST_G1_LAST),
    TableGroup("g1_short_middle", WHOLE_TABLE, 140),
    TableGroup("g2_short", WHOLE_TABLE, consts.CONST_G2_LAST),
    TableGroup("reserved_only", ((100, 127), (185, 191))),
    TableGroup("relocked_empty", ()),
    TableGroup("whole", WHOLE_TABLE),
    TableGroup("reset_relocked", (), reset=True),
    TableGroup("g2_only_lock_all", G2_PART, lock=7),
    TableGroup("parts_exact", BOTH_PARTS),
    TableGroup("reserved_filled", BOTH_PARTS, fill=RESERVED),
    TableGroup("g2_only_verify", G2_PART),
)


def loaded_indices(path):
    """Entry indices of the loaded table file."""
    indices = set()
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 2 and not line.startswith("//"):
            indices.add(int(words[0]))
    return indices


def hash_g1_consts_cases(cases, table_file):
    file_indices = loaded_indices(table_file)
    for group in TABLE_GROUPS:
        written = {index for first, last in group.ranges for index in range(first, last + 1)} & file_indices
        written |= {index for first, last in group.fill for index in range(first, last + 1)}
        written.discard(group.short)
        state = txn.TableState(locked=bool(group.lock & 1), written=frozenset(written))
        cases.consts_locked = state
        complete = (int(state.part_complete(txn.PART_G2)), int(state.part_complete(txn.PART_G1)))
        names = [hash_g1(cases, f"{group.name}_hash_g1", None).name,
                 cases.close(cases.hash_job(f"{group.name}_hash_g2")[0]).name]
        if group.name in ("unlocked", "g2_part"):
            names.append(hash_g1(cases, f"{group.name}_hash_g1_dst_uncommitted", Status.BAD_DST,
                                 dst_slot=cs.DST_UNCOMMITTED).name)
            names.append(hash_g1(cases, f"{group.name}_hash_g1_len_4097", Status.BAD_LENGTH, msg_len=4097).name)
        if group.name == "unlocked":
            case = cases.new(f"{group.name}_check_g1", txn.OPC_CHECK_G1)
            case.desc.key_addr = case.put(cs.KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
            names.append(cases.close(case, Status.OK).name)
        if group.name == "g1_part":
            names.append(cases.close(cases.verify_fast(f"{group.name}_fast", [cases.secret()]), Status.NO_CONSTANTS).name)
            names.append(cases.close(cases.verify_agg(f"{group.name}_agg", 1), Status.NO_CONSTANTS).name)
        if group.name == "g2_only_verify":
            secrets = [cases.secret() for _ in range(2)]
            names.append(cases.close(cases.verify_fast(f"{group.name}_fast", secrets, kfmt=txn.KFMT_AFFINE_TRUSTED)).name)
            names.append(cases.close(cases.verify_agg(f"{group.name}_agg", 1)).name)
        for name in names:
            TABLE_AT[name] = (group, complete)


def add_table_settings(path):
    """The table directives of each part case ahead of its end."""
    lines = []
    name = None
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == "case":
            name = words[2]
        if words == ["end"] and name in TABLE_AT:
            group, complete = TABLE_AT[name]
            if group.reset:
                lines.append("table_reset 1")
            lines += [f"table_range {first} {last}" for first, last in group.ranges]
            lines += [f"table_fill {first} {last}" for first, last in group.fill]
            if group.short:
                lines.append(f"table_short {group.short}")
            lines.append(f"table_lock {group.lock}")
            lines.append(f"table_complete {complete[0]} {complete[1]}")
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


def g2_point_real_y(rng):
    """A point of E2 with y.c1 = 0. With x = a + bi the c1 part of x^3 + 4(1 + i) is
    3a^2 b - b^3 + 4, which vanishes for a^2 = (b^3 - 4) / 3b."""
    while True:
        b = rng.randrange(1, P)
        a = fd.fp_sqrt((b * b * b - 4) * pow(3 * b, -1, P) % P)
        if a is None:
            continue
        y = fd.fp_sqrt(E2.rhs((a, b))[0])
        if y is not None and y != 0:
            point = ((a, b), (y, 0))
            assert E2.rhs(point[0]) == fd.f2_sqr(point[1])
            return point


# Byte of the encoding, counted from its start, that decides a rejection, for the latency figures
OFFENDING = {}
# Address of the deciding byte for the verify cases, and its place in a key or signature
OFFENDING_AT = {}
OFFENDING_BYTE = {}


def encoding_cases(cases, group):
    """CHECK_G1 or CHECK_G2 cases, named with the group's prefix."""
    rng = cases.rng
    g2 = group == "g2"
    size = txn.G2_COMPRESSED_BYTES if g2 else txn.G1_COMPRESSED_BYTES
    coordinates = size // 48
    opcode = txn.OPC_CHECK_G2 if g2 else txn.OPC_CHECK_G1
    offset = cs.SIG_OFFSET if g2 else cs.KEY_OFFSET
    curve = E2 if g2 else G1
    compress = enc.g2_compress if g2 else enc.g1_compress
    infinity = cn.INFINITY_G2 if g2 else cn.INFINITY_G1

    def put_encoding(case, data):
        addr = case.put(offset, data)
        if g2:
            case.desc.sig_addr = addr
        else:
            case.desc.key_addr = addr
        return addr

    def check(name, data, expected=None, offending=None, kfmt=0):
        case = cases.new(f"{group}_{name}", opcode, kfmt=kfmt)
        put_encoding(case, data)
        if offending is not None:
            OFFENDING[case.name] = offending
        return cases.close(case, expected)

    def valid_point():
        if g2:
            return enc.decode_g2_signature(cases.valid_signature())
        return G1.mul(G1_GEN, cases.secret())

    def off_curve_x():
        if g2:
            x = cn.g2_x_off_curve(rng)
            return [x[1], x[0]]
        return [cn.g1_x_off_curve(rng)]

    def outside_subgroup():
        return cn.g2_outside_subgroup(rng) if g2 else cn.g1_outside_subgroup(rng)

    # valid points, both signs
    for k in range(2):
        point = valid_point()
        check(f"valid_{k}", compress(point), Status.OK)
        check(f"valid_{k}_negated", compress(curve.neg(point)), Status.OK)
    if g2:
        point = g2_point_real_y(rng)
        check("y_c1_zero", compress(point))
        check("y_c1_zero_negated", compress(E2.neg(point)))

    # every flag combination on a valid x and on a zero x
    valid = compress(valid_point())
    for flags in range(8):
        bits = (enc.FLAG_C if flags & 4 else 0) | (enc.FLAG_I if flags & 2 else 0) | (enc.FLAG_S if flags & 1 else 0)
        label = f"c{flags >> 2 & 1}_i{flags >> 1 & 1}_s{flags & 1}"
        case = check(f"flags_{label}_valid_x", cn.with_flags(valid, bits, enc.FLAG_MASK & ~bits))
        if case.outcome.status == Status.BAD_FLAGS:
            OFFENDING[case.name] = 0
        case = check(f"flags_{label}_zero_x", cn.with_flags(bytes(size), bits))
        if case.outcome.status == Status.BAD_FLAGS:
            OFFENDING[case.name] = 0

    # infinity with one more bit set, in every beat and every coordinate
    positions = sorted({(0, 0x10), (0, 0x01), (15, 0x80), (16, 0x01), (31, 0x40), (32, 0x02), (47, 0x01)}
                       | ({(48, 0x80), (63, 0x01), (64, 0x20), (79, 0x04), (95, 0x01)} if g2 else set()))
    for byte, bit in positions:
        data = bytearray(infinity)
        data[byte] |= bit
        check(f"infinity_byte_{byte}_bit_{bit:02x}", bytes(data), Status.BAD_FLAGS, byte)

    # coordinate range, each coordinate in the order written
    labels = ("x_c1", "x_c0") if g2 else ("x",)
    for k in range(coordinates):
        last = 48 * k + 47
        for label, value in (("p", P), ("p_plus_1", P + 1)):
            words = [5] * coordinates
            words[k] = value
            check(f"{labels[k]}_equal_{label}", cn.raw_x_encoding(words, enc.FLAG_C), Status.X_OUT_OF_RANGE, last)
        words = [5] * coordinates
        words[k] = (1 << 381) - 1
        check(f"{labels[k]}_all_ones", cn.raw_x_encoding(words, enc.FLAG_C | enc.FLAG_S), Status.X_OUT_OF_RANGE,
              48 * k)
    check("x_p_minus_1", cn.raw_x_encoding([P - 1] * coordinates, enc.FLAG_C))

    # curve and subgroup
    for k in range(2):
        check(f"not_on_curve_{k}", cn.raw_x_encoding(off_curve_x(), enc.FLAG_C | (enc.FLAG_S if k else 0)),
              Status.NOT_ON_CURVE, size - 1)
    check("x_zero", cn.raw_x_encoding([0] * coordinates, enc.FLAG_C))
    for k in range(2):
        point = outside_subgroup()
        check(f"outside_subgroup_{k}", compress(point), Status.NOT_IN_SUBGROUP)
        check(f"outside_subgroup_{k}_negated", compress(curve.neg(point)), Status.NOT_IN_SUBGROUP)
    small = cn.g2_of_order(13, rng) if g2 else cn.G1_ORDER3
    name = "order_13" if g2 else "x_zero_order_3"
    check(name, compress(small), Status.NOT_IN_SUBGROUP)
    check(f"{name}_negated", compress(curve.neg(small)), Status.NOT_IN_SUBGROUP)
    check("infinity", infinity, Status.INFINITY)

    # bus error on each beat of the encoding
    for beat in range(size // txn.BEAT_BYTES):
        case = cases.new(f"{group}_read_error_beat_{beat}", opcode)
        addr = put_encoding(case, compress(valid_point()))
        case.memory.read_errors.append((addr + txn.BEAT_BYTES * beat, txn.BEAT_BYTES))
        cases.close(case, Status.BUS_ERROR)

    # a key is 48 bytes whatever kfmt says, so the beat after it is never read
    if not g2:
        for kfmt in (1, 2, 0xFF):
            case = cases.new(f"g1_kfmt_{kfmt}", opcode, kfmt=kfmt)
            addr = put_encoding(case, compress(valid_point()) + bytes(range(1, 49)))
            case.memory.read_errors.append((addr + 48, 48))
            cases.close(case, Status.OK)

    # abort targets, a latency trio and the jobs that keep the engine busy
    for phase in ("queued", "read", "field", "late_field", "neighbour", "done"):
        check(f"abort_{phase}", compress(valid_point()), Status.OK)
    for load in ("idle", "busy"):
        check(f"latency_bad_flags_{load}", cn.with_flags(valid, 0, enc.FLAG_C), Status.BAD_FLAGS, 0)
        words = [5] * coordinates
        words[-1] = P
        check(f"latency_x_range_{load}", cn.raw_x_encoding(words, enc.FLAG_C), Status.X_OUT_OF_RANGE, size - 1)
        check(f"latency_not_on_curve_{load}", cn.raw_x_encoding(off_curve_x(), enc.FLAG_C), Status.NOT_ON_CURVE,
              size - 1)
    for k in range(15):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))


def check_g2_cases(cases):
    encoding_cases(cases, "g2")
    rng = cases.rng

    def check(name, data, expected=None):
        case = cases.new(name, txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        cases.close(case, expected)

    # jobs for the mix with HASH_G2
    for k in range(4):
        check(f"mix_g2_valid_{k}", cases.valid_signature(), Status.OK)
    check("mix_g2_order_13", enc.g2_compress(cn.g2_of_order(13, rng)), Status.NOT_IN_SUBGROUP)
    check("mix_g2_outside_subgroup", enc.g2_compress(cn.g2_outside_subgroup(rng)), Status.NOT_IN_SUBGROUP)
    x = cn.g2_x_off_curve(rng)
    check("mix_g2_not_on_curve", cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C), Status.NOT_ON_CURVE)
    check("mix_g2_infinity", cn.INFINITY_G2, Status.INFINITY)
    for k in range(4):
        cases.close(*cases.hash_job(f"mix_hash_{k}"))


def check_g1_cases(cases):
    encoding_cases(cases, "g1")


def reset_cases(cases):
    rng = cases.rng

    def check_g2(name, data):
        case = cases.new(name, txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        cases.close(case)

    # traffic cut by the reset: long message reads and quick completions
    for k in range(6):
        cases.close(*cases.hash_job(f"before_long_{k}", msg_len=4096))
    for k in range(10):
        check_g2(f"before_reject_{k}", cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))
    for k in range(4):
        cases.close(*cases.hash_job(f"before_hash_{k}"))

    # jobs after the reset, some at the ring entries and addresses of the jobs before it
    for k in range(4):
        cases.close(*cases.hash_job(f"after_hash_{k}", msg_len=rng.choice((0, 32, 100))))
    check_g2("after_g2_valid", cases.valid_signature())
    x = cn.g2_x_off_curve(rng)
    check_g2("after_g2_not_on_curve", cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C))
    check_g2("after_g2_bad_flags", cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))
    case = cases.new("after_g1_valid", txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(cs.KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    cases.close(case)
    cases.close(cases.new("after_opcode_00", 0x00), Status.INVALID)
    cases.close(*cases.hash_job("after_bad_dst", dst_slot=cs.DST_UNCOMMITTED, expected=Status.BAD_DST))
    case, _ = cases.hash_job("after_msg_read_error", msg_len=64)
    case.memory.read_errors.append((case.desc.msg_addr + 48, 16))
    cases.close(case, Status.BUS_ERROR)

    # the first fetch after each reset, before the constants are loaded again
    check_g2("first_after_block_reset", cases.valid_signature())
    check_g2("first_after_fabric_reset", cases.valid_signature())


def verify_cases(cases):
    rng = cases.rng
    ok = Status.OK
    fast = txn.OPC_VERIFY_FAST
    secrets = [cases.secret() for _ in range(64)]
    key = G1.mul(G1_GEN, secrets[0])
    signature = cases.valid_signature()
    affine_key = enc.g1_uncompressed(key)
    x = cn.g2_x_off_curve(rng)
    sig_off_curve = cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C)
    key_off_curve = cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)

    def verify(name, opcode, expected, **options):
        if opcode == fast:
            case = cases.verify_fast(f"fast_{name}", options.pop("secrets", secrets[:4]), **options)
        else:
            case = cases.verify_agg(f"agg_{name}", options.pop("count", 4), **options)
        return case, expected

    def wrong_message(case):
        """The message in memory differs from the signed one in its last byte."""
        if case.desc.opcode == fast:
            addr = case.desc.msg_addr + case.desc.msg_len - 1
        else:
            addr = case.base + cs.PAIR_MSG_OFFSET + 31
        case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))

    for opcode in (fast, txn.OPC_VERIFY_AGG):
        key_field = "key_override"
        rows = [
            verify("ok", opcode, ok),
            verify("ok_affine", opcode, ok, kfmt=txn.KFMT_AFFINE_TRUSTED),
            verify("wrong_signature", opcode, Status.INVALID, sig_override=signature),
            verify("sig_bad_flags", opcode, Status.BAD_FLAGS, sig_override=cn.with_flags(signature, 0, enc.FLAG_C)),
            verify("sig_infinity_nonzero_bit", opcode, Status.BAD_FLAGS,
                   sig_override=cn.INFINITY_G2[:95] + b"\x01"),
            verify("sig_x_equal_p", opcode, Status.X_OUT_OF_RANGE, sig_override=cn.raw_x_encoding([P, 0], enc.FLAG_C)),
            verify("sig_not_on_curve", opcode, Status.NOT_ON_CURVE, sig_override=sig_off_curve),
            verify("sig_order_13", opcode, Status.NOT_IN_SUBGROUP,
                   sig_override=enc.g2_compress(cn.g2_of_order(13, rng))),
            verify("sig_outside_subgroup", opcode, Status.NOT_IN_SUBGROUP,
                   sig_override=enc.g2_compress(cn.g2_outside_subgroup(rng))),
            verify("sig_infinity", opcode, Status.INFINITY, sig_override=cn.INFINITY_G2),
            verify("key_bad_flags", opcode, Status.BAD_FLAGS,
                   **{key_field: {1: cn.with_flags(enc.g1_compress(key), 0, enc.FLAG_C)}}),
            verify("key_infinity_nonzero_bit", opcode, Status.BAD_FLAGS,
                   **{key_field: {1: cn.INFINITY_G1[:47] + b"\x01"}}),
            verify("key_x_equal_p", opcode, Status.X_OUT_OF_RANGE,
                   **{key_field: {2: cn.raw_x_encoding([P], enc.FLAG_C)}}),
            verify("key_not_on_curve", opcode, Status.NOT_ON_CURVE, **{key_field: {0: key_off_curve}}),
            verify("affine_key_not_on_curve", opcode, Status.NOT_ON_CURVE, kfmt=txn.KFMT_AFFINE_TRUSTED,
                   **{key_field: {3: affine_key[:95] + bytes([affine_key[95] ^ 1])}}),
            verify("affine_key_c_set", opcode, Status.BAD_FLAGS, kfmt=txn.KFMT_AFFINE_TRUSTED,
                   **{key_field: {0: cn.with_flags(affine_key, enc.FLAG_C)}}),
            verify("key_order_3", opcode, Status.NOT_IN_SUBGROUP,
                   **{key_field: {3: enc.g1_compress(cn.G1_ORDER3)}}),
            verify("key_outside_subgroup", opcode, Status.NOT_IN_SUBGROUP,
                   **{key_field: {2: enc.g1_compress(cn.g1_outside_subgroup(rng))}}),
            verify("key_infinity", opcode, Status.INFINITY, **{key_field: {1: cn.INFINITY_G1}}),
            verify("bad_dst", opcode, Status.BAD_DST),
            verify("dst_slot_9", opcode, Status.BAD_DST),
            verify("kfmt_2", opcode, Status.INVALID),
            verify("count_0", opcode, Status.INVALID),
            verify("count_above_limit", opcode, Status.INVALID),
            verify("sig_read_error", opcode, Status.BUS_ERROR),
            verify("key_read_error", opcode, Status.BUS_ERROR),
            verify("msg_read_error", opcode, Status.BUS_ERROR),
            verify("wrong_message", opcode, Status.INVALID),
            verify("abort", opcode, ok),
        ]
        for case, expected in rows:
            name = case.name.split("_", 1)[1]
            if name == "bad_dst":
                case.desc.dst_slot = cs.DST_UNCOMMITTED
            elif name == "dst_slot_9":
                case.desc.dst_slot = 9
            elif name == "kfmt_2":
                case.desc.kfmt = 2
            elif name == "count_0":
                case.desc.count = 0
            elif name == "count_above_limit":
                case.desc.count = txn.MAX_KEYS + 1 if opcode == fast else txn.MAX_PAIRS + 1
            elif name == "sig_read_error":
                case.memory.read_errors.append((case.desc.sig_addr + 80, 16))
            elif name == "key_read_error":
                size = txn.G1_COMPRESSED_BYTES
                key_addr = case.desc.key_addr if opcode == fast else case.base + cs.KEY_OFFSET
                case.memory.read_errors.append((key_addr + size, 16))
            elif name == "msg_read_error":
                msg_addr = case.desc.msg_addr if opcode == fast else case.base + cs.PAIR_MSG_OFFSET
                case.memory.read_errors.append((msg_addr, 16))
            elif name == "wrong_message":
                wrong_message(case)
            cases.close(case, expected)

    # VERIFY_FAST only
    cases.close(cases.verify_fast("fast_64_affine_keys", secrets, kfmt=txn.KFMT_AFFINE_TRUSTED), ok)
    cases.close(cases.verify_fast("fast_one_key_128_times", [secrets[0]] * 128), ok)
    s = secrets[1]
    cases.close(cases.verify_fast("fast_opposite_keys_infinity_signature", [s, R_ORDER - s]), Status.INFINITY)
    cases.close(cases.verify_fast("fast_three_affine_keys_infinity_signature",
                                  [s, secrets[2], R_ORDER - s - secrets[2]], kfmt=txn.KFMT_AFFINE_TRUSTED),
                Status.INFINITY)
    cases.close(cases.verify_fast("fast_msg_len_4097", secrets[:2], msg_len=4097), Status.BAD_LENGTH)
    cases.close(cases.verify_fast("fast_msg_len_0", secrets[:2], msg_len=0), ok)
    case = cases.verify_fast("fast_key_table_last_beat_error", secrets)
    case.memory.read_errors.append((case.desc.key_addr + 64 * 48 - 16, 16))
    cases.close(case, Status.BUS_ERROR)

    # VERIFY_AGG only
    cases.close(cases.verify_agg("agg_16_pairs", 16), ok)
    cases.close(cases.verify_agg("agg_swapped_pair", 4, swap_messages=True), Status.INVALID)
    cases.close(cases.verify_agg("agg_record_msg_len_4097", 4, record_override={2: 4097}), Status.BAD_LENGTH)
    case = cases.verify_agg("agg_record_read_error", 4)
    case.memory.read_errors.append((case.desc.key_addr + 32 * 3, 16))
    cases.close(case, Status.BUS_ERROR)

    # infinity signature over (K, m), (-K, m), whose pairing product is one
    case = cases.new("agg_infinity_signature_opposite_keys", txn.OPC_VERIFY_AGG, count=2)
    msg = cases.message(32)
    msg_addr = case.put(cs.PAIR_MSG_OFFSET, msg)
    records = b""
    for k, point in enumerate((key, G1.neg(key))):
        key_addr = case.put(cs.KEY_OFFSET + 48 * k, enc.g1_compress(point))
        records += txn.pack_pair_record(key_addr, msg_addr, len(msg))
    case.desc.key_addr = case.put(cs.RECORD_OFFSET, records)
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, cn.INFINITY_G2)
    cases.close(case, Status.INFINITY)

    # jobs that run while the key table error and its abort are handled
    for k in range(15):
        if k % 3 == 0:
            cases.close(cases.verify_fast(f"busy_fast_{k}", [cases.secret() for _ in range(2)]), ok)
        elif k % 3 == 1:
            cases.close(cases.verify_agg(f"busy_agg_{k}", 2), ok)
        else:
            cases.close(*cases.hash_job(f"busy_hash_{k}"))
    cs.fast_aggregate_infinity_cases(cases, secrets)


def verify_agg_127_cases(cases):
    cases.close(cases.verify_agg("agg_127_pairs", 127), Status.OK)

    # the last record's message differs from the signed one in its last byte
    case = cases.verify_agg("agg_127_wrong_message", 127)
    addr = case.base + cs.PAIR_MSG_OFFSET + cs.PAIR_MSG_STRIDE * 126 + 31
    case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))
    cases.close(case, Status.INVALID)


def verify_latency_cases(cases):
    """Rejections of a signature or key in VERIFY_FAST and VERIFY_AGG, each annotated with the byte
    that decides it. Key faults sit in the last key of the longest table."""
    rng = cases.rng
    fast = txn.OPC_VERIFY_FAST
    signature = cases.valid_signature()
    x = cn.g2_x_off_curve(rng)
    sig_off_curve = cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C)
    key_off_curve = cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)
    key = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
    affine_off_curve = key[:95] + bytes([key[95] ^ 1])

    def job(name, opcode, expected, offending, count=txn.MAX_KEYS, kfmt=txn.KFMT_COMPRESSED, last_key=None,
            sig=signature, record_length=None):
        key_size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
        if opcode == fast:
            count = min(count, txn.MAX_KEYS)
            overrides = {count - 1: last_key} if last_key else None
            case = cases.verify_fast(f"fast_{name}", [cases.secret() for _ in range(count)], kfmt=kfmt,
                                     key_override=overrides, sig_override=sig)
        else:
            count = min(count, txn.MAX_PAIRS)
            overrides = {count - 1: last_key} if last_key else None
            lengths = {count - 1: record_length} if record_length else None
            case = cases.verify_agg(f"agg_{name}", count, kfmt=kfmt, key_override=overrides, sig_override=sig,
                                    record_override=lengths)
        if offending == "sig":
            OFFENDING_AT[case.name] = case.desc.sig_addr + OFFENDING_BYTE[name.rsplit("_", 1)[0]]
        elif offending == "key":
            table = case.desc.key_addr if opcode == fast else case.base + cs.KEY_OFFSET
            OFFENDING_AT[case.name] = table + key_size * (count - 1) + OFFENDING_BYTE[name.rsplit("_", 1)[0]]
        elif offending == "record":
            OFFENDING_AT[case.name] = case.desc.key_addr + 32 * (count - 1) + 17
        cases.close(case, expected)

    OFFENDING_BYTE.update({"sig_bad_flags": 0, "sig_x_range": 95, "sig_not_on_curve": 95, "key_bad_flags": 0,
                           "key_x_range": 47, "key_not_on_curve": 47, "affine_key_not_on_curve": 95})
    for opcode in (fast, txn.OPC_VERIFY_AGG):
        for load in ("idle", "busy"):
            job(f"sig_not_on_curve_{load}", opcode, Status.NOT_ON_CURVE, "sig", count=2, sig=sig_off_curve)
            job(f"key_not_on_curve_{load}", opcode, Status.NOT_ON_CURVE, "key", last_key=key_off_curve)
            job(f"affine_key_not_on_curve_{load}", opcode, Status.NOT_ON_CURVE, "key",
                kfmt=txn.KFMT_AFFINE_TRUSTED, last_key=affine_off_curve)
        job("sig_bad_flags_idle", opcode, Status.BAD_FLAGS, "sig", count=2,
            sig=cn.with_flags(signature, 0, enc.FLAG_C))
        job("sig_x_range_idle", opcode, Status.X_OUT_OF_RANGE, "sig", count=2,
            sig=cn.raw_x_encoding([5, P], enc.FLAG_C))
        job("key_bad_flags_idle", opcode, Status.BAD_FLAGS, "key",
            last_key=cn.with_flags(enc.g1_compress(G1.mul(G1_GEN, cases.secret())), 0, enc.FLAG_C))
        job("key_x_range_idle", opcode, Status.X_OUT_OF_RANGE, "key", last_key=cn.raw_x_encoding([P], enc.FLAG_C))
        if opcode == fast:
            case = cases.verify_fast("fast_msg_len_4097_idle", [cases.secret()], msg_len=4097, sig_override=signature)
            cases.close(case, Status.BAD_LENGTH)
        else:
            job("record_msg_len_4097_idle", opcode, Status.BAD_LENGTH, "record", record_length=4097)
    for k in range(15):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))


def robust_cases(cases, count):
    """Malformed jobs of every opcode and rejection status, drawn on the list's seed, to run between
    the good jobs of the batch list."""
    rng = cases.rng
    signature = cases.valid_signature()

    def check(name, opcode, data, error_beat=None):
        case = cases.new(name, opcode)
        offset = cs.SIG_OFFSET if opcode == txn.OPC_CHECK_G2 else cs.KEY_OFFSET
        addr = case.put(offset, data)
        if opcode == txn.OPC_CHECK_G2:
            case.desc.sig_addr = addr
        else:
            case.desc.key_addr = addr
        if error_beat is not None:
            case.memory.read_errors.append((addr + txn.BEAT_BYTES * error_beat, txn.BEAT_BYTES))
        return case

    def g1_key():
        return enc.g1_compress(G1.mul(G1_GEN, cases.secret()))

    def sig_off_curve():
        x = cn.g2_x_off_curve(rng)
        return cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C)

    def verify(name, kind, opcode, **options):
        if opcode == txn.OPC_VERIFY_FAST:
            return cases.verify_fast(name, [cases.secret() for _ in range(options.pop("count", 3))], **options)
        return cases.verify_agg(name, options.pop("count", 3), **options)

    def draw(name, kind):
        g1 = txn.OPC_CHECK_G1
        g2 = txn.OPC_CHECK_G2
        opcode = rng.choice((txn.OPC_VERIFY_FAST, txn.OPC_VERIFY_AGG))
        if kind == 0:
            return cases.new(name, rng.choice((0x00, 0x07, 0x7F, 0xFF)))
        if kind == 1:
            return cases.hash_job(name, msg_len=4097)[0]
        if kind == 2:
            return cases.hash_job(name, dst_slot=rng.choice((cs.DST_UNCOMMITTED, 9)))[0]
        if kind == 3:
            case, _ = cases.hash_job(name, msg_len=rng.choice((64, 300)))
            case.memory.read_errors.append((case.desc.msg_addr + 16 * rng.randrange(4), 16))
            return case
        if kind == 4:
            case, _ = cases.hash_job(name)
            case.memory.write_errors.append((case.desc.out_addr + 16 * rng.randrange(12), 16))
            return case
        if kind == 5:
            return check(name, rng.choice((g1, g2)), cn.with_flags(
                g1_key() if rng.randrange(2) else signature, 0, enc.FLAG_C))
        if kind == 6:
            return check(name, g1, cn.raw_x_encoding([P + rng.randrange(3)], enc.FLAG_C))
        if kind == 7:
            return check(name, g2, cn.raw_x_encoding([5, P] if rng.randrange(2) else [P, 5], enc.FLAG_C))
        if kind == 8:
            return check(name, g1, cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C))
        if kind == 9:
            return check(name, g2, sig_off_curve())
        if kind == 10:
            return check(name, g1, enc.g1_compress(rng.choice((cn.g1_outside_subgroup(rng), cn.G1_ORDER3))))
        if kind == 11:
            return check(name, g2, enc.g2_compress(rng.choice((cn.g2_outside_subgroup(rng),
                                                               cn.g2_of_order(13, rng)))))
        if kind == 12:
            return check(name, g1, cn.INFINITY_G1) if rng.randrange(2) else check(name, g2, cn.INFINITY_G2)
        if kind == 13:
            return check(name, g1, g1_key(), rng.randrange(3)) if rng.randrange(2) else \
                check(name, g2, signature, rng.randrange(6))
        if kind == 14:
            case = verify(name, kind, opcode)
            field = rng.randrange(3)
            if field == 0:
                case.desc.kfmt = 2
            else:
                case.desc.count = 0 if field == 1 else txn.MAX_KEYS + 1
            return case
        if kind == 15:
            return verify(name, kind, opcode, sig_override=cn.with_flags(signature, 0, enc.FLAG_C))
        if kind == 16:
            return verify(name, kind, opcode, key_override={1: cn.with_flags(g1_key(), 0, enc.FLAG_C)})
        if kind == 17:
            return verify(name, kind, opcode, sig_override=cn.raw_x_encoding([P, 0], enc.FLAG_C))
        if kind == 18:
            return verify(name, kind, opcode, key_override={2: cn.raw_x_encoding([P], enc.FLAG_C)})
        if kind == 19:
            return verify(name, kind, opcode, sig_override=sig_off_curve())
        if kind == 20:
            return verify(name, kind, opcode, key_override={
                0: cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)})
        if kind == 21:
            key = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
            return verify(name, kind, opcode, kfmt=txn.KFMT_AFFINE_TRUSTED,
                          key_override={1: key[:95] + bytes([key[95] ^ 1])})
        if kind == 22:
            return verify(name, kind, opcode, sig_override=enc.g2_compress(cn.g2_outside_subgroup(rng)))
        if kind == 23:
            return verify(name, kind, opcode, key_override={2: enc.g1_compress(cn.g1_outside_subgroup(rng))})
        if kind == 24:
            return verify(name, kind, opcode, sig_override=cn.INFINITY_G2)
        if kind == 25:
            return verify(name, kind, opcode, key_override={0: cn.INFINITY_G1})
        if kind == 26:
            s = cases.secret()
            return cases.verify_fast(name, [s, R_ORDER - s])
        if kind == 27:
            if opcode == txn.OPC_VERIFY_FAST:
                return cases.verify_fast(name, [cases.secret()], msg_len=4097)
            return verify(name, kind, opcode, record_override={1: 4097})
        if kind == 28:
            case = verify(name, kind, opcode)
            case.desc.dst_slot = rng.choice((cs.DST_UNCOMMITTED, 9))
            return case
        case = verify(name, kind, opcode)
        target = rng.randrange(2)
        key_addr = case.desc.key_addr if opcode == txn.OPC_VERIFY_FAST else case.base + cs.KEY_OFFSET
        case.memory.read_errors.append((case.desc.sig_addr + 32 if target == 0 else key_addr + 48, 16))
        return case

    # Every kind once, the rest drawn, and the 127 records whose last key is outside the subgroup.
    # The long job comes first in the list, so it shares its tag with the first good job and
    # is posted after the good job halfway through the run.
    kinds = list(range(30)) + [rng.randrange(30) for _ in range(count - 31)]
    rng.shuffle(kinds)
    kinds.insert(0, None)
    for k, kind in enumerate(kinds):
        if kind is None:
            case = cases.verify_agg(f"bad_{k}", txn.MAX_PAIRS, sig_override=signature,
                                    key_override={txn.MAX_PAIRS - 1: enc.g1_compress(cn.g1_outside_subgroup(rng))})
            cases.close(case, Status.NOT_IN_SUBGROUP)
            continue
        case = cases.close(draw(f"bad_{k}", kind))
        if case.outcome.status == Status.OK:
            raise AssertionError(f"case {case.name}: malformed job of kind {kind} passes the model")


def mix_cases(cases, count):
    """Good and malformed jobs of every opcode, drawn on the list's seed."""
    rng = cases.rng

    def check_g2(name, data):
        case = cases.new(name, txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        return case

    def check_g1(name, data):
        case = cases.new(name, txn.OPC_CHECK_G1)
        case.desc.key_addr = case.put(cs.KEY_OFFSET, data)
        return case

    def draw(name):
        kind = rng.randrange(16)
        if kind == 0:
            return cases.hash_job(name, msg_len=rng.choice((0, 1, 55, 56, 64, 200, 4096)))[0]
        if kind == 1:
            case, _ = cases.hash_job(name, msg_len=rng.choice((64, 300)))
            case.memory.read_errors.append((case.desc.msg_addr + 32, 16))
            return case
        if kind == 2:
            case, _ = cases.hash_job(name)
            case.memory.write_errors.append((case.desc.out_addr + 16 * rng.randrange(12), 16))
            return case
        if kind == 3:
            case, _ = cases.hash_job(name, msg_len=rng.choice((4097, 32)),
                                     dst_slot=rng.choice((cs.DST_UNCOMMITTED, 9, 2)))
            return case
        if kind == 4:
            return check_g2(name, cases.valid_signature())
        if kind == 5:
            return check_g2(name, cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))
        if kind == 6:
            x = cn.g2_x_off_curve(rng)
            return check_g2(name, cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C))
        if kind == 7:
            return check_g2(name, enc.g2_compress(cn.g2_outside_subgroup(rng)))
        if kind == 8:
            return check_g1(name, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
        if kind == 9:
            return check_g1(name, enc.g1_compress(cn.G1_ORDER3))
        if kind == 10:
            count = rng.randrange(1, 9)
            return cases.verify_fast(name, [cases.secret() for _ in range(count)],
                                     kfmt=rng.choice((txn.KFMT_COMPRESSED, txn.KFMT_AFFINE_TRUSTED)))
        if kind == 11:
            return cases.verify_fast(name, [cases.secret() for _ in range(3)], sig_secret_delta=1)
        if kind == 12:
            return cases.verify_agg(name, rng.randrange(1, 5))
        if kind == 13:
            return cases.verify_agg(name, 3, swap_messages=True)
        if kind == 14:
            case = cases.verify_fast(name, [cases.secret() for _ in range(4)])
            case.memory.read_errors.append((case.desc.key_addr + 48 * rng.randrange(4), 16))
            return case
        return cases.new(name, rng.choice((0x00, 0x07, 0x7F)))

    for k in range(count):
        cases.close(draw(f"mix_{k}"))


# SIGN BITS, CONTEXT REUSE, STALE PAIRS, POOL PAGES AND REWRITES

def montgomery_sign_differs(value):
    """The above-half test on the Montgomery form of value disagrees with the canonical one."""
    return (fd.to_mont(value) > fd.HALF_P) != (value > fd.HALF_P)


def g2_sign_differs(y):
    """The same for the sign of a G2 y, which y.c0 decides only when y.c1 is zero."""
    return montgomery_sign_differs(y[1] if y[1] != 0 else y[0])


def flip_sign(data):
    return bytes([data[0] ^ enc.FLAG_S]) + data[1:]


def sign_cases(cases):
    """Keys and signatures whose sign a test on Montgomery values would get wrong, with each sign
    bit. A CHECK accepts either root, so VERIFY_FAST jobs carry such a key and signature, and the
    same job with either sign bit flipped must fail."""
    rng = cases.rng
    hashed = h2c.hash_to_g2(b"x", b"y", cases.table)

    def g1_point():
        while True:
            secret = cases.secret()
            point = G1.mul(G1_GEN, secret)
            if montgomery_sign_differs(point[1]):
                return secret, point

    def g2_point():
        while True:
            point = E2.mul(hashed, cases.secret())
            if g2_sign_differs(point[1]):
                return point

    def check(name, opcode, data, expected):
        case = cases.new(name, opcode)
        if opcode == txn.OPC_CHECK_G2:
            case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        else:
            case.desc.key_addr = case.put(cs.KEY_OFFSET, data)
        cases.close(case, expected)

    for k in range(2):
        _, point = g1_point()
        check(f"g1_sign_{k}", txn.OPC_CHECK_G1, enc.g1_compress(point), Status.OK)
        check(f"g1_sign_{k}_negated", txn.OPC_CHECK_G1, enc.g1_compress(G1.neg(point)), Status.OK)
        point = g2_point()
        check(f"g2_sign_{k}", txn.OPC_CHECK_G2, enc.g2_compress(point), Status.OK)
        check(f"g2_sign_{k}_negated", txn.OPC_CHECK_G2, enc.g2_compress(E2.neg(point)), Status.OK)
    while True:
        point = g2_point_real_y(rng)
        if montgomery_sign_differs(point[1][0]):
            break
    check("g2_sign_y_c1_zero", txn.OPC_CHECK_G2, enc.g2_compress(point), Status.NOT_IN_SUBGROUP)
    check("g2_sign_y_c1_zero_negated", txn.OPC_CHECK_G2, enc.g2_compress(E2.neg(point)),
          Status.NOT_IN_SUBGROUP)

    secret, key = g1_point()
    while True:
        msg = cases.message(32)
        signature = E2.mul(h2c.hash_to_g2(msg, cs.DST_TABLE[cs.DST_MAIN], cases.table), secret)
        if g2_sign_differs(signature[1]):
            break
    for name, key_data, sig_data, expected in (
            ("fast_sign", enc.g1_compress(key), enc.g2_compress(signature), Status.OK),
            ("fast_sign_key_flipped", flip_sign(enc.g1_compress(key)), enc.g2_compress(signature),
             Status.INVALID),
            ("fast_sign_signature_flipped", enc.g1_compress(key), flip_sign(enc.g2_compress(signature)),
             Status.INVALID)):
        case = cases.new(name, txn.OPC_VERIFY_FAST, count=1, msg_len=len(msg))
        case.desc.msg_addr = case.put(cs.MSG_OFFSET, msg)
        case.desc.key_addr = case.put(cs.KEY_OFFSET, key_data)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, sig_data)
        cases.close(case, expected)


def reuse_cases(cases):
    """A key table whose last beat fails while 15 jobs run, then a job in the context it frees."""
    case = cases.verify_fast("key_table_last_beat_error", [cases.secret() for _ in range(64)])
    case.memory.read_errors.append((case.desc.key_addr + 64 * txn.G1_COMPRESSED_BYTES - txn.BEAT_BYTES,
                                    txn.BEAT_BYTES))
    cases.close(case, Status.BUS_ERROR)
    for k in range(5):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))
        case = cases.new(f"busy_g2_{k}", txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, cases.valid_signature())
        cases.close(case, Status.OK)
        case = cases.new(f"busy_g1_{k}", txn.OPC_CHECK_G1)
        case.desc.key_addr = case.put(cs.KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
        cases.close(case, Status.OK)
    cases.close(cases.verify_fast("reuse_fast", [cases.secret() for _ in range(2)]), Status.OK)


def stale_pair_cases(cases):
    """VERIFY_FAST jobs that leave (-g1, S1) as pair 0 of every context, and VERIFY_AGG jobs after
    them. The forged one's records verify against S1 but not against its own signature."""
    affine = txn.KFMT_AFFINE_TRUSTED
    secret = cases.secret()
    msg = cases.message(32)
    signature = enc.g2_compress(E2.mul(h2c.hash_to_g2(msg, cs.DST_TABLE[cs.DST_MAIN], cases.table), secret))
    key = enc.g1_uncompressed(G1.mul(G1_GEN, secret))
    for k in range(16):
        case = cases.new(f"prime_{k}", txn.OPC_VERIFY_FAST, kfmt=affine, count=1, msg_len=len(msg))
        case.desc.msg_addr = case.put(cs.MSG_OFFSET, msg)
        case.desc.key_addr = case.put(cs.KEY_OFFSET, key)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, signature)
        cases.close(case, Status.OK)
    cases.close(cases.verify_agg("agg_forged", 1, kfmt=affine, secrets=[secret], messages=[msg],
                                 sig_override=cases.valid_signature()), Status.INVALID)
    cases.close(cases.verify_agg("agg_own", 1, kfmt=affine), Status.OK)


POOL_HOLDER_TAG = 0xC0


def pool_cases(cases):
    """Fifteen holders of one pool page each under one tag, a job that waits for two pages, two jobs
    that need all 16 pages and fail on the first message they read after the grant, and a holder of
    one page that completes INVALID while those two wait."""
    affine = txn.KFMT_AFFINE_TRUSTED
    for k in range(15):
        case = cases.verify_agg(f"holder_{k}", 9, kfmt=affine)
        case.desc.tag = POOL_HOLDER_TAG
        cases.close(case, Status.OK)
    cases.close(cases.verify_agg("waiter", 10, kfmt=affine), Status.OK)
    for k in range(2):
        case = cases.verify_agg(f"full_{k}", txn.MAX_PAIRS, kfmt=affine, sig_override=cases.valid_signature())
        first_msg = txn.unpack_pair_record(case.memory.read(case.desc.key_addr, txn.PAIR_RECORD_BYTES))[1]
        case.memory.read_errors.append((first_msg, txn.BEAT_BYTES))
        cases.close(case, Status.BUS_ERROR)
    cases.close(cases.verify_agg("invalid_holder", 2, kfmt=affine, sig_override=cases.valid_signature()),
                Status.INVALID)


# Host memory of each rewrite case after its first reading, and the status that the list expects
# besides the one on the expect line
REWRITES = {}
ALT_STATUS = {}


def rewrite_cases(cases):
    """Keys and signatures rewritten by the host after the first reading of a job."""
    rng = cases.rng

    def rewrite(case, addr, data):
        after = txn.HostMemory.from_regions(dict(case.memory.regions()))
        after.write(addr, data)
        statuses = txn.run_job_rewritten(case.desc, case.memory, after, cs.DST_TABLE, table=cases.table)
        case.outcome = txn.Outcome(statuses[0])
        if len(statuses) > 1:
            ALT_STATUS[case.name] = statuses[1]
        REWRITES[case.name] = (addr, data)

    def check(name, opcode, data, new_data):
        case = cases.new(name, opcode)
        if opcode == txn.OPC_CHECK_G2:
            addr = case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        else:
            addr = case.desc.key_addr = case.put(cs.KEY_OFFSET, data)
        cases.close(case, Status.OK)
        rewrite(case, addr, new_data)

    def g1_key():
        return enc.g1_compress(G1.mul(G1_GEN, cases.secret()))

    check("g1_to_infinity", txn.OPC_CHECK_G1, g1_key(), cn.INFINITY_G1)
    check("g2_to_infinity", txn.OPC_CHECK_G2, cases.valid_signature(), cn.INFINITY_G2)
    check("g1_to_other_key", txn.OPC_CHECK_G1, g1_key(), g1_key())
    check("g1_to_outside_subgroup", txn.OPC_CHECK_G1, g1_key(), enc.g1_compress(cn.g1_outside_subgroup(rng)))
    key = g1_key()
    check("g1_to_bad_flags", txn.OPC_CHECK_G1, key, cn.with_flags(key, 0, enc.FLAG_C))
    x = cn.g2_x_off_curve(rng)
    check("g2_to_off_curve", txn.OPC_CHECK_G2, cases.valid_signature(), cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C))
    case = cases.verify_fast("fast_key_to_infinity", [cases.secret() for _ in range(2)])
    cases.close(case, Status.OK)
    rewrite(case, case.desc.key_addr + txn.G1_COMPRESSED_BYTES, cn.INFINITY_G1)
    if case.outcome.status != Status.INFINITY:
        raise AssertionError("a key rewritten to infinity must complete INFINITY")


def add_rewrites(path):
    """rewrite and alt_status lines ahead of each rewrite case's end."""
    lines = []
    name = None
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == "case":
            name = words[2]
        if words == ["end"] and name in REWRITES:
            addr, data = REWRITES[name]
            for piece_addr, piece in cs._chunks(addr, data):
                lines.append(f"rewrite {piece_addr:016x} {len(piece)} {cs._le_hex(piece)}")
        if words == ["end"] and name in ALT_STATUS:
            lines.append(f"alt_status {ALT_STATUS[name]} {Status.NAMES[ALT_STATUS[name]]}")
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


# ABORTS SPREAD OVER THE VERIFY PHASES

# Abort points of the spread list, latest first: the key format, an anchor (the n-th read burst that
# starts at a beat of the job's own inputs) and a delay in cycles after it. Reading 0 aborts after
# the completion. Each phase row is aimed at from the last anchor before it, so the delays follow
# the row lengths seen at the top level and may need retuning when the microcode changes.
COMPRESSED = txn.KFMT_COMPRESSED
AFFINE = txn.KFMT_AFFINE_TRUSTED
ABORT_FAST = (
    (AFFINE, "done", 0, 8), (AFFINE, "msg", 1, 185_000), (AFFINE, "msg", 1, 110_000), (AFFINE, "msg", 1, 60_000),
    (AFFINE, "msg", 1, 8), (AFFINE, "key", 2, 8_000), (COMPRESSED, "key", 2, 2_000), (AFFINE, "sig", 2, 60_000),
    (AFFINE, "sig", 2, 50_000), (COMPRESSED, "sig", 2, 8), (COMPRESSED, "key", 1, 8), (COMPRESSED, "sig", 1, 8),
)
ABORT_AGG = (
    (AFFINE, "msg", 1, 200_000), (AFFINE, "msg", 1, 125_000), (AFFINE, "msg", 1, 60_000), (AFFINE, "msg", 1, 8),
    (AFFINE, "record", 3, 8), (AFFINE, "record", 2, 8), (AFFINE, "sig", 2, 60_000), (AFFINE, "sig", 2, 50_000),
    (COMPRESSED, "sig", 2, 8), (COMPRESSED, "record", 1, 8), (COMPRESSED, "sig", 1, 8),
)
ABORT_AT = {}


def abort_verify_cases(cases):
    """A VERIFY_AGG of two records that holds one pool page and completes INVALID, a 127-record job
    that waits for the whole pool behind it and fails on its first message, then VERIFY_FAST jobs
    of one key and VERIFY_AGG jobs of one record, every second one of each command with a signature
    that does not verify. The two commands alternate, latest abort first, so that the jobs aborted
    late are admitted first."""
    case = cases.verify_agg("pool_holder", 2, kfmt=AFFINE, sig_override=cases.valid_signature())
    ABORT_AT[case.name] = (0, 0, 8)
    cases.close(case, Status.INVALID)
    case = cases.verify_agg("pool_waiter", txn.MAX_PAIRS, kfmt=AFFINE, sig_override=cases.valid_signature())
    first_msg = txn.unpack_pair_record(case.memory.read(case.desc.key_addr, txn.PAIR_RECORD_BYTES))[1]
    case.memory.read_errors.append((first_msg, txn.BEAT_BYTES))
    ABORT_AT[case.name] = (0, 0, 8)
    cases.close(case, Status.BUS_ERROR)

    jobs = []
    for k in range(max(len(ABORT_FAST), len(ABORT_AGG))):
        jobs += [("fast", k, ABORT_FAST[k])] if k < len(ABORT_FAST) else []
        jobs += [("agg", k, ABORT_AGG[k])] if k < len(ABORT_AGG) else []
    for kind, k, (kfmt, anchor, reading, delay) in jobs:
        invalid = k % 2 == 1
        name = f"{kind}_{'affine' if kfmt == AFFINE else 'compressed'}_{anchor}_{reading}_{delay}"
        if kind == "fast":
            case = cases.verify_fast(name, [cases.secret()], kfmt=kfmt, sig_secret_delta=int(invalid))
            beats = {"sig": case.desc.sig_addr, "key": case.desc.key_addr, "msg": case.desc.msg_addr}
        else:
            case = cases.verify_agg(name, 1, kfmt=kfmt, sig_override=cases.valid_signature() if invalid else None)
            beats = {"sig": case.desc.sig_addr, "record": case.desc.key_addr, "key": case.base + cs.KEY_OFFSET,
                     "msg": case.base + cs.PAIR_MSG_OFFSET}
        ABORT_AT[name] = (beats.get(anchor, 0), reading, delay)
        cases.close(case, Status.INVALID if invalid else Status.OK)


# PAGE HOLDER ABORTED IN ITS PER-PAIR WORK

# Abort points of the holders: the record whose key or message is the anchor, the reading of that
# beat counted from the holder's grant, and a delay in cycles after it. Record 0 is pair 1, in the
# context's private slot, so the holder stores into its first pool page from record 1 on. A
# record's key is read a few cycles after the record and its P follows, and the message of record k
# is read about 73,560 cycles before record k + 1, whose read follows the STORE of Q. The first two
# points aim at the P of pair 2 and the last at its Q, and need retuning when the microcode changes.
HOLDER_RECORDS = 122  # takes all 16 pool pages
ABORT_POOL = (
    ("key", 1, 1, 40),
    ("key", 1, 1, 140),
    ("msg", 1, 1, 73_450),
)


def abort_pool_cases(cases):
    """For each abort point, a VERIFY_AGG of 122 records that takes the whole pool and a VERIFY_AGG
    of two records that waits for one page behind it. Every second waiting job has a second message
    that differs from the signed one in its last byte."""
    affine = txn.KFMT_AFFINE_TRUSTED
    for k, (anchor, record, reading, delay) in enumerate(ABORT_POOL):
        case = cases.verify_agg(f"holder_{k}", HOLDER_RECORDS, kfmt=affine, sig_override=cases.valid_signature())
        key_addr, msg_addr, _ = txn.unpack_pair_record(
            case.memory.read(case.desc.key_addr + txn.PAIR_RECORD_BYTES * record, txn.PAIR_RECORD_BYTES))
        ABORT_AT[case.name] = (msg_addr if anchor == "msg" else key_addr, reading, delay)
        cases.close(case, Status.INVALID)
        case = cases.verify_agg(f"next_{k}", 2, kfmt=affine)
        if k % 2:
            addr = case.base + cs.PAIR_MSG_OFFSET + cs.PAIR_MSG_STRIDE + 31
            case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))
        cases.close(case, Status.INVALID if k % 2 else Status.OK)


# ABORTS IN THE PAIRING OF VERIFY_FAST

# Leads in cycles before the completion timed for the job's position, counted from its own message
# read. The band jobs share one tag and one ABORT, written that lead before the earliest timed
# completion of the band.
ABORT_BAND_LEAD = 40
ABORT_BAND_TAG = 0xB0
ABORT_PAIRING_LEAD = (60_000, 20_000)


def abort_pairing_cases(cases):
    """Rounds of four VERIFY_FAST jobs of one trusted key, every second one with a signature that
    does not verify: a timing round, a band round under one tag, and a round of two jobs aborted in
    their Miller loop and final exponentiation beside two that run to completion."""
    affine = txn.KFMT_AFFINE_TRUSTED

    def job(name, k, expected=None):
        invalid = k % 2 == 1
        case = cases.verify_fast(name, [cases.secret()], kfmt=affine, sig_secret_delta=int(invalid))
        return case, Status.INVALID if invalid else Status.OK

    for k in range(4):
        cases.close(*job(f"timing_{k}", k))
    for k in range(4):
        case, expected = job(f"band_{k}", k)
        case.desc.tag = ABORT_BAND_TAG
        ABORT_AT[case.name] = (case.desc.msg_addr, 1, ABORT_BAND_LEAD)
        cases.close(case, expected)
    for k, lead in enumerate(ABORT_PAIRING_LEAD):
        case, expected = job(f"pairing_{k}", k)
        ABORT_AT[case.name] = (case.desc.msg_addr, 1, lead)
        cases.close(case, expected)
    cases.close(*job("after_ok", 2))
    cases.close(*job("after_invalid", 3))


# ABORTS IN THE MULTI-PAIRING OF A PAGE HOLDER

# A blocker of 114 records takes 15 pool pages and is aborted only at the end, so every link of two
# records holds the last page while the next link waits for it. The first link times the span from
# the end of its hashing to its completion, and each aborted link is aborted at a share of that
# span, given in percent as the delay of its abort point.
AGG_WAIT_BLOCKER_RECORDS = 114  # 15 pages
AGG_WAIT_SHARES = (10, 35, 65, 90)


def abort_agg_wait_cases(cases):
    """A blocker that holds 15 pages, a chain of VERIFY_AGG jobs of two records that each hold the
    16th page in turn, the first timed and the last run to completion, the others aborted in their
    multi-pairing, and a job that needs all 16 pages and fails on its first message once granted.
    Every second link has a second message that differs from the signed one in its last byte."""
    affine = txn.KFMT_AFFINE_TRUSTED
    case = cases.verify_agg("blocker", AGG_WAIT_BLOCKER_RECORDS, kfmt=affine, sig_override=cases.valid_signature())
    cases.close(case, Status.INVALID)
    links = len(AGG_WAIT_SHARES) + 2
    for k in range(links):
        case = cases.verify_agg(f"link_{k}", 2, kfmt=affine)
        if k % 2:
            addr = case.base + cs.PAIR_MSG_OFFSET + cs.PAIR_MSG_STRIDE + 31
            case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))
        if 0 < k < links - 1:
            second_msg = txn.unpack_pair_record(
                case.memory.read(case.desc.key_addr + txn.PAIR_RECORD_BYTES, txn.PAIR_RECORD_BYTES))[1]
            ABORT_AT[case.name] = (second_msg, 1, AGG_WAIT_SHARES[k - 1])
        cases.close(case, Status.INVALID if k % 2 else Status.OK)
    case = cases.verify_agg("full", txn.MAX_PAIRS, kfmt=affine, sig_override=cases.valid_signature())
    first_msg = txn.unpack_pair_record(case.memory.read(case.desc.key_addr, txn.PAIR_RECORD_BYTES))[1]
    case.memory.read_errors.append((first_msg, txn.BEAT_BYTES))
    cases.close(case, Status.BUS_ERROR)


# PAGE HOLDER ABORTED WITH ITS STORES IN TRANSPORT

TRANSPORT_ROUNDS = 3
TRANSPORT_FILLER_RECORDS = 114  # 15 pool pages, so one page is left for the holders


def abort_transport_cases(cases):
    """A VERIFY_AGG that holds 15 pool pages, and for each round a VERIFY_AGG of two records that
    holds the last page and is aborted in its Miller loop, beside one of two records that waits
    for that page. Every second waiting job has a second message that differs from the signed
    one in its last byte."""
    affine = txn.KFMT_AFFINE_TRUSTED
    cases.close(cases.verify_agg("filler", TRANSPORT_FILLER_RECORDS, kfmt=affine,
                                 sig_override=cases.valid_signature()), Status.INVALID)
    for k in range(TRANSPORT_ROUNDS):
        cases.close(cases.verify_agg(f"holder_{k}", 2, kfmt=affine), Status.OK)
        case = cases.verify_agg(f"next_{k}", 2, kfmt=affine)
        if k % 2:
            addr = case.base + cs.PAIR_MSG_OFFSET + cs.PAIR_MSG_STRIDE + 31
            case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))
        cases.close(case, Status.INVALID if k % 2 else Status.OK)


# VERIFY_BATCH
# Seeds whose first scalar is and is not a multiple of 3, for a trusted key of order 3
ORDER_3_ENTROPY = b"Hodder-BLS order-3 key entropy F"
OTHER_ENTROPY = b"Hodder-BLS order-3 key entropy A"


def batch_cases(cases):
    ok = Status.OK
    affine = txn.KFMT_AFFINE_TRUSTED
    for count, kfmt in ((1, txn.KFMT_COMPRESSED), (2, affine), (8, txn.KFMT_COMPRESSED), (16, affine)):
        name = f"ok_{count}_affine" if kfmt == affine else f"ok_{count}"
        cases.close(cases.verify_batch(name, count, kfmt=kfmt), ok)

    # a signature over another message at the first, a middle and the last record
    for name, record in (("bad_signature_first", 0), ("bad_signature_middle", 2), ("bad_signature_last", 4)):
        secrets = [cases.secret() for _ in range(5)]
        cases.close(cases.verify_batch(name, 5, secrets=secrets, signed={record: (secrets[record], cases.message(32))}),
                    Status.INVALID)

    # signatures moved by D and -D keep their sum
    secrets = [cases.secret() for _ in range(2)]
    messages = [cases.message(32) for _ in range(2)]
    shift = E2.mul(h2c.hash_to_g2(b"shift", b"D", cases.table), cases.secret())
    moved = {}
    for k, offset in ((0, shift), (1, E2.neg(shift))):
        signature = E2.mul(h2c.hash_to_g2(messages[k], cs.DST_TABLE[cs.DST_MAIN], cases.table), secrets[k])
        moved[k] = enc.g2_compress(E2.add(signature, offset))
    cases.close(cases.verify_batch("cancelling_pair", 2, secrets=secrets, messages=messages, sig_override=moved),
                Status.INVALID)
    case = cases.verify_agg("cancelling_pair_agg", 2, secrets=secrets, messages=messages)
    total = E2.add(*(enc.decode_g2_signature(moved[k]) for k in range(2)))
    case.memory.write(case.desc.sig_addr, enc.g2_compress(total))
    cases.close(case, ok)


def batch_rejection_cases(cases):
    """Every status of a signature and of a key at the first and the last of three records."""
    rng = cases.rng
    affine = txn.KFMT_AFFINE_TRUSTED
    key = G1.mul(G1_GEN, cases.secret())
    signature = cases.valid_signature()
    affine_key = enc.g1_uncompressed(key)
    x = cn.g2_x_off_curve(rng)
    signatures = {
        "bad_flags": (cn.with_flags(signature, 0, enc.FLAG_C), Status.BAD_FLAGS),
        "x_out_of_range": (cn.raw_x_encoding([P, 0], enc.FLAG_C), Status.X_OUT_OF_RANGE),
        "not_on_curve": (cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C), Status.NOT_ON_CURVE),
        "not_in_subgroup": (enc.g2_compress(cn.g2_outside_subgroup(rng)), Status.NOT_IN_SUBGROUP),
        "infinity": (cn.INFINITY_G2, Status.INFINITY),
    }
    keys = {
        "bad_flags": (cn.with_flags(enc.g1_compress(key), 0, enc.FLAG_C), Status.BAD_FLAGS, txn.KFMT_COMPRESSED),
        "x_out_of_range": (cn.raw_x_encoding([P], enc.FLAG_C), Status.X_OUT_OF_RANGE, txn.KFMT_COMPRESSED),
        "not_on_curve": (cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C), Status.NOT_ON_CURVE,
                         txn.KFMT_COMPRESSED),
        "not_in_subgroup": (enc.g1_compress(cn.g1_outside_subgroup(rng)), Status.NOT_IN_SUBGROUP,
                            txn.KFMT_COMPRESSED),
        "infinity": (cn.INFINITY_G1, Status.INFINITY, txn.KFMT_COMPRESSED),
        "affine_bad_flags": (cn.with_flags(affine_key, enc.FLAG_C), Status.BAD_FLAGS, affine),
        "affine_not_on_curve": (affine_key[:95] + bytes([affine_key[95] ^ 1]), Status.NOT_ON_CURVE, affine),
        "affine_infinity": (enc.g1_uncompressed(None), Status.INFINITY, affine),
    }
    for place, record in (("first", 0), ("last", 2)):
        for name, (data, status) in signatures.items():
            cases.close(cases.verify_batch(f"sig_{name}_{place}", 3, sig_override={record: data}), status)
        for name, (data, status, kfmt) in keys.items():
            cases.close(cases.verify_batch(f"key_{name}_{place}", 3, kfmt=kfmt, key_override={record: data}), status)
        cases.close(cases.verify_batch(f"msg_len_4097_{place}", 3, record_override={record: 4097}), Status.BAD_LENGTH)

        case = cases.verify_batch(f"record_read_error_{place}", 3)
        case.memory.read_errors.append((case.desc.key_addr + txn.PAIR_RECORD_BYTES * record + 16, 16))
        cases.close(case, Status.BUS_ERROR)
        case = cases.verify_batch(f"key_read_error_{place}", 3)
        case.memory.read_errors.append((cs.unpack_batch_record(case, record)[0] + 32, 16))
        cases.close(case, Status.BUS_ERROR)
        case = cases.verify_batch(f"msg_read_error_{place}", 3)
        case.memory.read_errors.append((cs.unpack_batch_record(case, record)[1], 16))
        cases.close(case, Status.BUS_ERROR)

        # The test sets the error window after the first reading of the signature, so the file
        # holds the status without the window.
        case = cases.verify_batch(f"sig_second_read_error_{place}", 3)
        case.memory.read_errors.append((cs.unpack_batch_record(case, record)[3] + 64, 16))
        cases.close(case, Status.BUS_ERROR)
        case.memory.read_errors.clear()


def batch_seed_cases(cases):
    """A trusted key of order 3 as the only record, run as the first job after an INSTANTIATE."""
    for name, entropy, status in (("order_3_key_divides", ORDER_3_ENTROPY, Status.INFINITY),
                                  ("order_3_key", OTHER_ENTROPY, Status.INVALID)):
        case = cases.verify_batch(name, 1, kfmt=txn.KFMT_AFFINE_TRUSTED,
                                  key_override={0: enc.g1_uncompressed(cn.G1_ORDER3)})
        case.seed = (entropy, cs.BATCH_NONCE)
        cases.close(case, status)
    for name in ("unseeded", "unseeded_after_uninstantiate"):
        case = cases.verify_batch(name, 2)
        case.unseeded = True
        cases.close(case, Status.NO_SEED)
    cases.close(cases.verify_batch("seeded", 2), Status.OK)
    case = cases.verify_batch("unseeded_bad_dst", 1)
    case.desc.dst_slot = cs.DST_UNCOMMITTED
    case.unseeded = True
    cases.close(case, Status.BAD_DST)


def batch_absent_cases(cases):
    for name, kfmt in (("batch", txn.KFMT_COMPRESSED), ("batch_affine", txn.KFMT_AFFINE_TRUSTED)):
        case = cases.verify_batch(name, 2, kfmt=kfmt)
        case.unseeded = True
        cases.close(case, Status.INVALID)
    case = cases.verify_batch("batch_dst_uncommitted", 1, kfmt=txn.KFMT_AFFINE_TRUSTED)
    case.desc.dst_slot = cs.DST_UNCOMMITTED
    cases.close(case, Status.INVALID)


def batch_127_cases(cases):
    cases.close(cases.verify_batch("ok_127", 127), Status.OK)
    case = cases.verify_batch("invalid_127", 127)
    addr = cs.unpack_batch_record(case, 126)[1] + 31
    case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 1]))
    cases.close(case, Status.INVALID)


def drain_cases(cases):
    """CHECK_G2 jobs cut by DRAIN and a reset of the block alone, and the job after each reset."""
    for k in range(3):
        case = cases.new(f"drain_infinity_{k}", txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, cn.INFINITY_G2)
        cases.close(case, Status.INFINITY)
    case = cases.new("after_reset_bad_flags", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))
    cases.close(case, Status.BAD_FLAGS)
    cases.close(*cases.hash_job("after_sweep_hash"))


def drain_port_cases(cases):
    """One job for each kind of memory request that DRAIN can find waiting in the build, results
    split at a 4 KiB boundary among them, and the job run after each reset."""
    build = cases.build
    affine = txn.KFMT_AFFINE_TRUSTED
    case = cases.new("port_check_g2", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, cn.INFINITY_G2)
    cases.close(case, Status.INFINITY)
    cases.close(*cases.hash_job("port_hash_g2"))
    case, _ = cases.hash_job("port_hash_g2_split")
    case.desc.out_addr = case.base + 0x3000 - txn.RESULT_BYTES // 2
    cases.close(case, Status.OK)
    cases.close(*cases.hash_job("port_hash_g2_long", msg_len=txn.MSG_MAX_BYTES))
    if build != "no_g1":
        hash_g1(cases, "port_hash_g1")
        hash_g1(cases, "port_hash_g1_split", out_shift=48)
        case = cases.new("port_check_g1", txn.OPC_CHECK_G1)
        case.desc.key_addr = case.put(cs.KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
        cases.close(case, Status.OK)
    if build == "default":
        cases.close(cases.verify_fast("port_fast", [cases.secret() for _ in range(4)]), Status.OK)
        cases.close(cases.verify_agg("port_agg", 2), Status.OK)
        cases.close(cases.verify_batch("port_batch", 2), Status.OK)
    if build == "no_g1":
        cases.close(cases.verify_agg("port_agg", 2, kfmt=affine), Status.OK)
    case = cases.new("after_reset_bad_flags", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))
    cases.close(case, Status.BAD_FLAGS)


def uninstantiate_race_cases(cases):
    """One record with a trusted key, and the status of the same job with the DRBG uninstantiated
    at admission as its second status."""
    def race(name, expected, **options):
        case = cases.verify_batch(name, 1, kfmt=txn.KFMT_AFFINE_TRUSTED, **options)
        cases.close(case, expected)
        unseeded = txn.run_job(case.desc, case.memory, cs.DST_TABLE, cases.consts_locked, cases.table, cases.build)
        ALT_STATUS[case.name] = unseeded.status

    race("race_bad_flags", Status.BAD_FLAGS, sig_override={0: cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C)})
    race("race_valid", Status.OK)


# HOST WRITES AGAINST ADMISSION
RACE_STAGED_DST = 5  # slot whose bytes are staged and committed to the slot that a job names


def admission_race_cases(cases):
    """Jobs whose admission a register write can change, each with the status of the other order
    as its second status. A read error ends a job that passed admission within a few cycles."""
    def other_order(case, expected, **options):
        cases.close(case, expected)
        setting = dict(dst_table=cs.DST_TABLE, consts_locked=True)
        setting.update(options)
        other = txn.run_job(case.desc, case.memory, setting["dst_table"], setting["consts_locked"], cases.table,
                            cases.build, scalars=setting.get("scalars", cases.scalars(case)))
        ALT_STATUS[case.name] = other.status
        assert other.status != case.outcome.status, case.name

    def read_error(case, addr, length):
        case.memory.read_errors.append((addr, length))
        return case

    # The table unlocked or locked
    case, _ = cases.hash_job("unlock_hash", msg_len=32)
    other_order(read_error(case, case.desc.msg_addr, 32), Status.BUS_ERROR, consts_locked=False)
    case, _ = cs.hash_g1_job(cases, "unlock_hash_g1", msg_len=32)
    other_order(read_error(case, case.desc.msg_addr, 32), Status.BUS_ERROR, consts_locked=False)
    case = cases.verify_fast("unlock_fast", [cases.secret()])
    other_order(read_error(case, case.desc.sig_addr, 96), Status.BUS_ERROR, consts_locked=False)
    case = cases.verify_agg("unlock_agg", 1)
    other_order(read_error(case, case.desc.sig_addr, 96), Status.BUS_ERROR, consts_locked=False)
    case = cases.verify_batch("unlock_batch", 1, kfmt=txn.KFMT_AFFINE_TRUSTED)
    other_order(read_error(case, case.desc.key_addr, txn.PAIR_RECORD_BYTES), Status.BUS_ERROR,
                consts_locked=False)
    assert case.outcome.scalars_drawn == 0

    # An empty slot committed, and a committed slot rewritten under a job that hashes with it
    staged = {**cs.DST_TABLE, cs.DST_UNCOMMITTED: cs.DST_TABLE[RACE_STAGED_DST]}
    case, _ = cases.hash_job("commit_empty", msg_len=32, dst_slot=cs.DST_UNCOMMITTED)
    other_order(read_error(case, case.desc.msg_addr, 32), Status.BAD_DST, dst_table=staged)
    case, _ = cases.hash_job("rewrite_old", msg_len=32)
    cases.close(case, Status.OK)
    twin = cases.new("rewrite_new", txn.OPC_HASH_G2)
    twin.desc = dataclasses.replace(case.desc)
    twin.memory = case.memory
    twin.outcome = txn.run_job(twin.desc, twin.memory, {**cs.DST_TABLE, cs.DST_MAIN: cs.DST_TABLE[RACE_STAGED_DST]},
                               True, cases.table, cases.build)
    assert twin.outcome.status == Status.OK and twin.outcome.writes != case.outcome.writes

    # The DRBG instantiated or not at admission
    case = cases.verify_batch("seed_bad_flags", 1, kfmt=txn.KFMT_AFFINE_TRUSTED,
                              sig_override={0: cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C)})
    other_order(case, Status.BAD_FLAGS, scalars=None)
    assert case.outcome.scalars_drawn == 0


# REJECTIONS BEHIND A STALLED BEAT
STALL_POSITIONS = (15, 7, 0)  # offset of the deciding byte in its beat
STALL_LATE_BYTE = 20  # nonzero byte of an infinity encoding, or where x first exceeds p
STALL_RECORDS = 3
STALL_FAULT_RECORD = 1
STALL_MOVED_KEY = 0x6000
STALL_MOVED_SIG = 0x7000
LENGTH_HIGH_BYTE = 17  # high byte of a record's msg_len, which decides a length above 4096


def deciding_byte(data, compressed):
    """Index of the byte that decides a flag or range rejection: the flag byte, the first nonzero
    byte after it in an infinity encoding, or the first byte at which a coordinate, in the order
    written, exceeds p (its last byte when it equals p)."""
    flags = data[0] & enc.FLAG_MASK
    if bool(flags & enc.FLAG_C) != compressed or (not compressed and flags & enc.FLAG_S):
        return 0
    if flags & enc.FLAG_I:
        if flags & enc.FLAG_S or data[0] & 0x1F:
            return 0
        return next(k for k in range(1, len(data)) if data[k])
    body = bytearray(data)
    body[0] &= 0x1F
    limit = P.to_bytes(48, "big")
    for start in range(0, len(data), 48):
        for k in range(48):
            if body[start + k] != limit[k]:
                if body[start + k] > limit[k]:
                    return start + k
                break
        else:
            return start + 47
    return None


def above_p_at(byte, rng):
    """48 bytes that match p up to byte, exceed it there and are random after it."""
    limit = P.to_bytes(48, "big")
    assert limit[byte] < 0xFF
    return limit[:byte] + bytes([limit[byte] + 1]) + bytes(rng.randrange(256) for _ in range(47 - byte))


def relocate(case, addr, length, new_addr):
    data = case.memory.read(addr, length)
    for k in range(length):
        del case.memory.data[addr + k]
    case.memory.write(new_addr, data)
    return new_addr


def stall_encodings(cases):
    """Faulty encodings by kind: (bytes, compressed, status)."""
    rng = cases.rng
    key = enc.g1_compress(G1.mul(G1_GEN, cases.secret()))
    affine = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
    signature = cases.valid_signature()
    late = STALL_LATE_BYTE
    g1_infinity = bytearray(cn.INFINITY_G1)
    g1_infinity[late] = 0x01
    g2_infinity = bytearray(cn.INFINITY_G2)
    g2_infinity[late] = 0x01
    g2_infinity_c0 = bytearray(cn.INFINITY_G2)
    g2_infinity_c0[48 + late] = 0x80
    return {
        "g1_i_with_x_bit": (b"\xC4" + key[1:], True, Status.BAD_FLAGS),
        "g1_c_clear": (cn.with_flags(key, 0, enc.FLAG_C), True, Status.BAD_FLAGS),
        "g1_infinity_late_bit": (bytes(g1_infinity), True, Status.BAD_FLAGS),
        "g1_x_above_p": (cn.with_flags(above_p_at(late, rng), enc.FLAG_C), True, Status.X_OUT_OF_RANGE),
        "g2_i_with_x_bit": (b"\xC4" + signature[1:], True, Status.BAD_FLAGS),
        "g2_c_clear": (cn.with_flags(signature, 0, enc.FLAG_C), True, Status.BAD_FLAGS),
        "g2_infinity_late_bit": (bytes(g2_infinity), True, Status.BAD_FLAGS),
        "g2_infinity_x_c0_bit": (bytes(g2_infinity_c0), True, Status.BAD_FLAGS),
        "g2_x_c1_above_p": (cn.with_flags(above_p_at(late, rng) + signature[48:], enc.FLAG_C), True,
                            Status.X_OUT_OF_RANGE),
        "g2_x_c0_above_p": (signature[:48] + above_p_at(late, rng), True, Status.X_OUT_OF_RANGE),
        "affine_c_set": (cn.with_flags(affine, enc.FLAG_C), False, Status.BAD_FLAGS),
        "affine_y_above_p": (affine[:48] + above_p_at(late, rng), False, Status.X_OUT_OF_RANGE),
    }


def stall_reject_cases(cases, verify=True):
    """Flag, range and length rejections whose deciding byte sits at each offset of
    STALL_POSITIONS in its beat, for CHECK_G1 and CHECK_G2 and, with verify, for a key of
    VERIFY_FAST, the key and the length of a VERIFY_AGG record and the key, signature and length
    of a VERIFY_BATCH record."""
    encodings = stall_encodings(cases)
    affine = txn.KFMT_AFFINE_TRUSTED
    compressed = txn.KFMT_COMPRESSED
    fault = STALL_FAULT_RECORD

    def shift_for(addr, position):
        return (position - addr) % txn.BEAT_BYTES

    def close(case, deciding, status):
        assert deciding % txn.BEAT_BYTES == int(case.name.rsplit("_", 1)[1]), case.name
        OFFENDING_AT[case.name] = deciding
        cases.close(case, status)

    def check(kind, opcode, label, position):
        data, _, status = encodings[label]
        byte = deciding_byte(data, True)
        case = cases.new(f"stall_{kind}_at_{position}", opcode)
        offset = cs.SIG_OFFSET if opcode == txn.OPC_CHECK_G2 else cs.KEY_OFFSET
        addr = case.put(offset + shift_for(case.base + offset + byte, position), data)
        if opcode == txn.OPC_CHECK_G2:
            case.desc.sig_addr = addr
        else:
            case.desc.key_addr = addr
        close(case, addr + byte, status)

    def fast_key(kind, label, kfmt, position):
        data, _, status = encodings[label]
        size = len(data)
        byte = deciding_byte(data, kfmt == compressed)
        overrides = {fault: data}
        case = cases.verify_fast(f"stall_{kind}_at_{position}", [cases.secret() for _ in range(STALL_RECORDS)],
                                 kfmt=kfmt, key_override=overrides)
        table = case.desc.key_addr
        moved = table + shift_for(table + size * fault + byte, position)
        case.desc.key_addr = relocate(case, table, size * STALL_RECORDS, moved)
        close(case, moved + size * fault + byte, status)

    def record_key(kind, builder, label, kfmt, position):
        data, _, status = encodings[label]
        byte = deciding_byte(data, kfmt == compressed)
        case = builder(f"stall_{kind}_at_{position}", STALL_RECORDS, kfmt=kfmt, key_override={fault: data})
        record = case.desc.key_addr + txn.PAIR_RECORD_BYTES * fault
        old = int.from_bytes(case.memory.read(record, 8), "little")
        target = case.base + STALL_MOVED_KEY
        moved = relocate(case, old, len(data), target + shift_for(target + byte, position))
        case.memory.write(record, moved.to_bytes(8, "little"))
        close(case, moved + byte, status)

    def batch_signature(kind, label, position):
        data, _, status = encodings[label]
        byte = deciding_byte(data, True)
        case = cases.verify_batch(f"stall_{kind}_at_{position}", STALL_RECORDS, sig_override={fault: data})
        record = case.desc.key_addr + txn.PAIR_RECORD_BYTES * fault
        old = int.from_bytes(case.memory.read(record + 24, 8), "little")
        target = case.base + STALL_MOVED_SIG
        moved = relocate(case, old, len(data), target + shift_for(target + byte, position))
        case.memory.write(record + 24, moved.to_bytes(8, "little"))
        close(case, moved + byte, status)

    def record_length(kind, builder, position):
        case = builder(f"stall_{kind}_at_{position}", STALL_RECORDS, record_override={fault: txn.MSG_MAX_BYTES + 1})
        table = case.desc.key_addr
        byte = txn.PAIR_RECORD_BYTES * fault + LENGTH_HIGH_BYTE
        moved = table + shift_for(table + byte, position)
        case.desc.key_addr = relocate(case, table, txn.PAIR_RECORD_BYTES * STALL_RECORDS, moved)
        close(case, moved + byte, Status.BAD_LENGTH)

    for position in STALL_POSITIONS:
        for label in ("g1_i_with_x_bit", "g1_c_clear", "g1_infinity_late_bit", "g1_x_above_p"):
            check(f"check_{label}", txn.OPC_CHECK_G1, label, position)
        for label in ("g2_i_with_x_bit", "g2_c_clear", "g2_infinity_late_bit", "g2_infinity_x_c0_bit",
                      "g2_x_c1_above_p", "g2_x_c0_above_p"):
            check(f"check_{label}", txn.OPC_CHECK_G2, label, position)
        if not verify:
            continue
        fast_key("fast_key_i_with_x_bit", "g1_i_with_x_bit", compressed, position)
        fast_key("fast_key_x_above_p", "g1_x_above_p", compressed, position)
        fast_key("fast_affine_c_set", "affine_c_set", affine, position)
        fast_key("fast_affine_y_above_p", "affine_y_above_p", affine, position)
        record_key("agg_key_c_clear", cases.verify_agg, "g1_c_clear", compressed, position)
        record_key("agg_key_x_above_p", cases.verify_agg, "g1_x_above_p", compressed, position)
        record_key("agg_affine_y_above_p", cases.verify_agg, "affine_y_above_p", affine, position)
        record_length("agg_record_length", cases.verify_agg, position)
        record_key("batch_key_i_with_x_bit", cases.verify_batch, "g1_i_with_x_bit", compressed, position)
        batch_signature("batch_sig_x_c0_above_p", "g2_x_c0_above_p", position)
        record_length("batch_record_length", cases.verify_batch, position)



# STALL PROBES
# Placements of a deciding byte: its offset in the beat, or the last byte of a 4 KiB page
# (page_end) or the first byte of the next page (page_start) with the encoding across the
# boundary
PROBE_OFFSETS = ("0", "7", "15")
PROBE_PAGES = ("page_end", "page_start")
PROBE_PLACEMENTS = PROBE_OFFSETS + PROBE_PAGES
PROBE_REGION = 0x20000  # free space of a case for moved encodings and tables
PROBE_REGION_STRIDE = 0x4000
PROBE_BUSY_RECORDS = 8
PROBE_BUSY_HASHES = 12
DESC_LENGTH_BYTE = 7  # high byte of a descriptor's msg_len
PROBE_LENGTHS = {"4097": txn.MSG_MAX_BYTES + 1, "1100": 0x1100, "ffff": 0xFFFF}


def probe_start(region, byte, length, placement):
    """Address at which an encoding of length bytes starts so that its byte number byte lands as
    the placement asks, or None when a page placement would not split the encoding."""
    page = region + 0x1000
    if placement == "page_end":
        return page - 1 - byte if length - byte > 1 else None
    if placement == "page_start":
        return page - byte if byte > 0 else None
    return region + (int(placement) - region - byte) % txn.BEAT_BYTES


def infinity_with(size, byte, value, flags):
    data = bytearray(size)
    data[0] = flags
    data[byte] |= value
    return bytes(data)


def equal_p(flags=0):
    return cn.with_flags(P.to_bytes(48, "big"), flags)


def above_p_from(byte, rng, flags=0):
    return cn.with_flags(above_p_at(byte, rng), flags)


def probe_encodings(cases):
    """Faulty encodings by format and kind: (bytes, status). Every kind names where its deciding
    byte lies."""
    rng = cases.rng
    c = enc.FLAG_C
    i = enc.FLAG_I
    s = enc.FLAG_S
    key = enc.g1_compress(G1.mul(G1_GEN, cases.secret()))
    affine = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
    signature = cases.valid_signature()
    flags, range_ = Status.BAD_FLAGS, Status.X_OUT_OF_RANGE
    g1 = {
        "c_clear": (cn.with_flags(key, 0, c), flags),
        "s_without_c": (cn.with_flags(key, s, c), flags),
        "c_i_s": (infinity_with(48, 0, 0, c | i | s), flags),
        "i_without_c": (infinity_with(48, 0, 0, i), flags),
        "i_x_bit": (b"\xC4" + key[1:], flags),
        "infinity_bit_1": (infinity_with(48, 1, 0x80, c | i), flags),
        "infinity_bit_24": (infinity_with(48, 24, 0x01, c | i), flags),
        "infinity_bit_47": (infinity_with(48, 47, 0x01, c | i), flags),
        "x_equal_p": (equal_p(c), range_),
        "x_above_p_0": (above_p_from(0, rng, c), range_),
        "x_above_p_24": (above_p_from(24, rng, c), range_),
        "x_above_p_47": (above_p_from(47, rng, c), range_),
    }
    g2 = {
        "c_clear": (cn.with_flags(signature, 0, c), flags),
        "c_i_s": (infinity_with(96, 0, 0, c | i | s), flags),
        "i_without_c": (infinity_with(96, 0, 0, i), flags),
        "i_x_bit": (b"\xC4" + signature[1:], flags),
        "infinity_bit_47": (infinity_with(96, 47, 0x01, c | i), flags),
        "infinity_bit_48": (infinity_with(96, 48, 0x80, c | i), flags),
        "infinity_bit_95": (infinity_with(96, 95, 0x01, c | i), flags),
        "x_c1_equal_p": (equal_p(c) + signature[48:], range_),
        "x_c0_equal_p": (signature[:48] + equal_p(), range_),
        "x_c1_above_p_0": (above_p_from(0, rng, c) + signature[48:], range_),
        "x_c1_above_p_24": (above_p_from(24, rng, c) + signature[48:], range_),
        "x_c1_above_p_47": (above_p_from(47, rng, c) + signature[48:], range_),
        "x_c0_above_p_48": (signature[:48] + above_p_from(0, rng), range_),
        "x_c0_above_p_72": (signature[:48] + above_p_from(24, rng), range_),
        "x_c0_above_p_95": (signature[:48] + above_p_from(47, rng), range_),
    }
    trusted = {
        "c_set": (cn.with_flags(affine, c), flags),
        "s_set": (cn.with_flags(affine, s), flags),
        "i_s": (infinity_with(96, 0, 0, i | s), flags),
        "c_i": (infinity_with(96, 0, 0, c | i), flags),
        "infinity_bit_47": (infinity_with(96, 47, 0x01, i), flags),
        "infinity_bit_95": (infinity_with(96, 95, 0x01, i), flags),
        "x_equal_p": (equal_p() + affine[48:], range_),
        "y_equal_p": (affine[:48] + equal_p(), range_),
        "x_above_p_0": (above_p_from(0, rng) + affine[48:], range_),
        "x_above_p_47": (above_p_from(47, rng) + affine[48:], range_),
        "y_above_p_48": (affine[:48] + above_p_from(0, rng), range_),
        "y_above_p_95": (affine[:48] + above_p_from(47, rng), range_),
    }
    return {"g1": g1, "g2": g2, "trusted": trusted}, signature


class StallProbes:
    """Cases named stall_<kind>_at_<placement>, each with one fault whose deciding byte is placed
    as named. A job of several records names the faulty one in its kind."""

    def __init__(self, cases, build):
        self.cases = cases
        self.build = build
        self.encodings, self.signature = probe_encodings(cases)

    def region(self, slot):
        return PROBE_REGION + PROBE_REGION_STRIDE * slot

    def next_base(self):
        return cs.REGION_BASE + len(self.cases.cases) * cs.REGION_BYTES

    def close(self, case, addr, status):
        OFFENDING_AT[case.name] = addr
        self.cases.close(case, status)

    def deciding(self, data, fmt):
        byte = deciding_byte(data, fmt != "trusted")
        assert byte is not None
        return byte

    def check(self, fmt, kind, placement):
        """CHECK_G1 or CHECK_G2 of one encoding."""
        data, status = self.encodings[fmt][kind]
        byte = self.deciding(data, fmt)
        start = probe_start(self.next_base() + self.region(0), byte, len(data), placement)
        if start is None:
            return
        opcode = txn.OPC_CHECK_G1 if fmt == "g1" else txn.OPC_CHECK_G2
        case = self.cases.new(f"stall_check_{fmt}_{kind}_at_{placement}", opcode)
        case.memory.write(start, data)
        if fmt == "g1":
            case.desc.key_addr = start
        else:
            case.desc.sig_addr = start
        self.close(case, start + byte, status)

    def kfmt(self, fmt):
        return txn.KFMT_AFFINE_TRUSTED if fmt == "trusted" else txn.KFMT_COMPRESSED

    def builder(self, opcode, name, count, fmt, **options):
        secrets = [self.cases.secret() for _ in range(count)]
        kfmt = self.kfmt(fmt)
        if opcode == txn.OPC_VERIFY_FAST:
            return self.cases.verify_fast(name, secrets, kfmt=kfmt,
                                          sig_override=options.pop("sig", self.signature), **options)
        if opcode == txn.OPC_VERIFY_AGG:
            return self.cases.verify_agg(name, count, kfmt=kfmt, secrets=secrets,
                                         sig_override=options.pop("sig", self.signature), **options)
        overrides = {k: self.signature for k in range(count)}
        overrides.update(options.pop("sig_override", {}))
        return self.cases.verify_batch(name, count, kfmt=kfmt, secrets=secrets, sig_override=overrides, **options)

    def fast_key(self, fmt, kind, record, count, placement, suffix=""):
        data, status = self.encodings[fmt][kind]
        byte = self.deciding(data, fmt)
        size = len(data)
        start = probe_start(self.next_base() + self.region(0), size * record + byte, size * count,
                            placement)
        if start is None:
            return
        case = self.builder(txn.OPC_VERIFY_FAST, f"stall_fast_{fmt}_key{record}_{kind}_at_{placement}{suffix}",
                            count, fmt, key_override={record: data})
        case.desc.key_addr = relocate(case, case.desc.key_addr, size * count, start)
        self.close(case, start + size * record + byte, status)

    def signature_of(self, opcode, kind, placement, count=STALL_RECORDS, record=0, suffix=""):
        """The signature of VERIFY_FAST or VERIFY_AGG, or the signature of one VERIFY_BATCH
        record."""
        data, status = self.encodings["g2"][kind]
        byte = self.deciding(data, "g2")
        start = probe_start(self.next_base() + self.region(1), byte, len(data), placement)
        if start is None:
            return
        name = {txn.OPC_VERIFY_FAST: "fast_sig", txn.OPC_VERIFY_AGG: "agg_sig",
                txn.OPC_VERIFY_BATCH: f"batch_sig{record}"}[opcode]
        name = f"stall_{name}_{kind}_at_{placement}{suffix}"
        if opcode == txn.OPC_VERIFY_BATCH:
            case = self.builder(opcode, name, count, "g1", sig_override={record: data})
            field = case.desc.key_addr + txn.PAIR_RECORD_BYTES * record + 24
            old = int.from_bytes(case.memory.read(field, 8), "little")
            case.memory.write(field, relocate(case, old, len(data), start).to_bytes(8, "little"))
        else:
            fmt = "trusted" if self.build == "no_g1" else "g1"
            case = self.builder(opcode, name, count, fmt, sig=data)
            case.desc.sig_addr = relocate(case, case.desc.sig_addr, len(data), start)
        self.close(case, start + byte, status)

    def record_key(self, opcode, fmt, kind, record, count, placement, suffix=""):
        data, status = self.encodings[fmt][kind]
        byte = self.deciding(data, fmt)
        start = probe_start(self.next_base() + self.region(2), byte, len(data), placement)
        if start is None:
            return
        name = "agg" if opcode == txn.OPC_VERIFY_AGG else "batch"
        case = self.builder(opcode, f"stall_{name}_{fmt}_key{record}_{kind}_at_{placement}{suffix}", count, fmt,
                            key_override={record: data})
        field = case.desc.key_addr + txn.PAIR_RECORD_BYTES * record
        old = int.from_bytes(case.memory.read(field, 8), "little")
        case.memory.write(field, relocate(case, old, len(data), start).to_bytes(8, "little"))
        self.close(case, start + byte, status)

    def record_length(self, opcode, length, record, count, placement, suffix=""):
        fmt = "trusted" if self.build == "no_g1" else "g1"
        table_bytes = txn.PAIR_RECORD_BYTES * count
        byte = txn.PAIR_RECORD_BYTES * record + LENGTH_HIGH_BYTE
        start = probe_start(self.next_base() + self.region(3), byte, table_bytes, placement)
        if start is None:
            return
        name = "agg" if opcode == txn.OPC_VERIFY_AGG else "batch"
        case = self.builder(opcode, f"stall_{name}_length{record}_{length}_at_{placement}{suffix}", count, fmt,
                            record_override={record: PROBE_LENGTHS[length]})
        case.desc.key_addr = relocate(case, case.desc.key_addr, table_bytes, start)
        self.close(case, start + byte, Status.BAD_LENGTH)

    def descriptor_length(self, opcode, length, keys="g1", count=1):
        """A descriptor's msg_len, decided by byte 7 of the ring entry, which the testbench knows."""
        kind = txn.OPCODE_NAMES[opcode].lower()
        if (keys, count) != ("g1", 1):
            kind += f"_{keys}_{count}"
        name = f"stall_desc_{kind}_{length}_at_{DESC_LENGTH_BYTE}"
        if opcode == txn.OPC_VERIFY_FAST:
            case = self.builder(opcode, name, count, keys, msg_len=PROBE_LENGTHS[length])
        else:
            case, _ = self.cases.hash_job(name, msg_len=PROBE_LENGTHS[length])
            case.desc.opcode = opcode
        self.cases.close(case, Status.BAD_LENGTH)


def records_of(count):
    return {"first": 0, "middle": count // 2, "last": count - 1}


def stall_probe_cases(cases):
    """Every kind of deciding byte of CHECK_G1 and CHECK_G2 at every placement, and a coarser
    sweep of the keys, signatures and record lengths of the verify commands at their first,
    middle and last record. The build without pairing has the checks alone."""
    probes = StallProbes(cases, cases.build)
    has_g1 = cases.build != "no_g1"
    for placement in PROBE_PLACEMENTS:
        if has_g1:
            for kind in probes.encodings["g1"]:
                probes.check("g1", kind, placement)
        for kind in probes.encodings["g2"]:
            probes.check("g2", kind, placement)
    if txn.OPC_VERIFY_AGG not in txn.BUILDS[cases.build]:
        return

    # A deciding byte at the first and last byte of a beat for every record, and each page
    # placement for the middle one
    def sweep(one, kinds, count):
        for kind in kinds:
            for place, record in records_of(count).items():
                for placement in PROBE_OFFSETS if place != "middle" else PROBE_PLACEMENTS:
                    if place != "middle" and placement == "7":
                        continue
                    one(kind, record, placement)

    count = STALL_RECORDS
    signature_kinds = ("c_i_s", "infinity_bit_95", "x_c1_equal_p", "x_c0_above_p_72")
    length_kinds = tuple(PROBE_LENGTHS)
    key_kinds = {"g1": ("c_clear", "infinity_bit_47", "x_equal_p", "x_above_p_24"),
                 "trusted": ("c_i", "infinity_bit_95", "x_above_p_47", "y_equal_p")}
    formats = ("g1", "trusted") if has_g1 else ("trusted",)
    for placement in PROBE_PLACEMENTS:
        for kind in signature_kinds:
            if has_g1:
                probes.signature_of(txn.OPC_VERIFY_FAST, kind, placement)
            probes.signature_of(txn.OPC_VERIFY_AGG, kind, placement)
    for fmt in formats:
        if has_g1:
            sweep(lambda kind, record, placement: probes.fast_key(fmt, kind, record, count, placement),
                  key_kinds[fmt], count)
            sweep(lambda kind, record, placement: probes.record_key(txn.OPC_VERIFY_BATCH, fmt, kind, record,
                                                                     count, placement), key_kinds[fmt], count)
        sweep(lambda kind, record, placement: probes.record_key(txn.OPC_VERIFY_AGG, fmt, kind, record, count,
                                                                placement), key_kinds[fmt], count)
    sweep(lambda kind, record, placement: probes.record_length(txn.OPC_VERIFY_AGG, kind, record, count, placement),
          length_kinds, count)
    if has_g1:
        sweep(lambda kind, record, placement: probes.record_length(txn.OPC_VERIFY_BATCH, kind, record, count,
                                                                   placement), length_kinds, count)
        sweep(lambda kind, record, placement: probes.signature_of(txn.OPC_VERIFY_BATCH, kind, placement,
                                                                  record=record), signature_kinds, count)


DESC_BUSY_LENGTHS = tuple(32 + 199 * k // 15 for k in range(16))  # 32 to 231 bytes
DESC_UNKNOWN_OPCODE = 0x08
DESC_FULL_JOBS = 18  # two queued completions and sixteen contexts


def bad_flags_check_g2(cases, name):
    return point_check(cases, name, txn.OPC_CHECK_G2, cn.with_flags(cases.valid_signature(), 0, enc.FLAG_C))


def stall_descriptor_cases(cases):
    """BAD_LENGTH decided by the msg_len of a descriptor, for each opcode of the build that checks
    it; descriptors rejected from their first 16 bytes behind a valid one that waits for a
    context, which sixteen HASH_G2 jobs hold or finished jobs keep while the completion ring is
    full; and the descriptors of the fetch error cases."""
    probes = StallProbes(cases, cases.build)
    opcodes = [op for op in (txn.OPC_HASH_G2, txn.OPC_HASH_G1, txn.OPC_VERIFY_FAST) if op in txn.BUILDS[cases.build]]
    for opcode in opcodes:
        for length in PROBE_LENGTHS:
            probes.descriptor_length(opcode, length)
    if txn.OPC_VERIFY_FAST in opcodes:
        for keys, count in (("trusted", 1), ("g1", 128), ("trusted", 128)):
            probes.descriptor_length(txn.OPC_VERIFY_FAST, "1100", keys, count)

    # contexts taken, one waiting for a context, then a rejection, twice
    for k, length in enumerate(DESC_BUSY_LENGTHS):
        cases.close(*cases.hash_job(f"desc_busy_{k}", msg_len=length))
    cases.close(*cases.hash_job("desc_waiting_0", msg_len=64))
    case, _ = cases.hash_job("desc_behind_length", msg_len=txn.MSG_MAX_BYTES + 1)
    cases.close(case, Status.BAD_LENGTH)
    cases.close(*cases.hash_job("desc_waiting_1", msg_len=100))
    cases.close(cases.new("desc_behind_opcode", DESC_UNKNOWN_OPCODE), Status.INVALID)

    # contexts held by finished jobs while the completion ring is full, then the same pair
    for k in range(DESC_FULL_JOBS):
        cases.close(bad_flags_check_g2(cases, f"desc_full_{k}"), Status.BAD_FLAGS)
    cases.close(bad_flags_check_g2(cases, "desc_full_waiting"), Status.BAD_FLAGS)
    case, _ = cases.hash_job("desc_full_behind", msg_len=PROBE_LENGTHS["1100"])
    cases.close(case, Status.BAD_LENGTH)

    # rejected from the first 16 bytes, rejected at admission, rejected on the input, and a follower
    case, _ = cases.hash_job("fetch_length", msg_len=txn.MSG_MAX_BYTES + 1)
    cases.close(case, Status.BAD_LENGTH)
    cases.close(cases.new("fetch_opcode", DESC_UNKNOWN_OPCODE), Status.INVALID)
    cases.close(cases.new("fetch_count", txn.OPC_VERIFY_AGG, kfmt=txn.KFMT_AFFINE_TRUSTED, count=0),
                Status.INVALID)
    case, _ = cases.hash_job("fetch_bad_dst", dst_slot=cs.DST_UNCOMMITTED)
    cases.close(case, Status.BAD_DST)
    for name in ("fetch_flags", "fetch_follower"):
        cases.close(bad_flags_check_g2(cases, name), Status.BAD_FLAGS)


def stall_busy_cases(cases):
    """HASH_G2 jobs that keep the field unit and the write port busy, then probes whose faults
    sit behind the first pass of several good records. Every deciding byte has more of its
    encoding or table after it, so the held line is read."""
    for k in range(PROBE_BUSY_HASHES):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))
    probes = StallProbes(cases, cases.build)
    count = PROBE_BUSY_RECORDS
    last = count - 1
    for placement in ("15", "page_start"):
        probes.check("g1", "c_i_s", "page_end" if placement == "page_start" else placement)
        probes.check("g2", "x_c1_above_p_24", placement)
        probes.fast_key("g1", "x_above_p_24", last, count, placement, "_busy")
        probes.fast_key("trusted", "infinity_bit_47", last, count, placement, "_busy")
        probes.signature_of(txn.OPC_VERIFY_FAST, "infinity_bit_48", placement, count, suffix="_busy")
        probes.signature_of(txn.OPC_VERIFY_AGG, "x_c0_above_p_72", placement, count, suffix="_busy")
        probes.record_key(txn.OPC_VERIFY_AGG, "g1", "x_above_p_24", last, count, placement, "_busy")
        probes.record_key(txn.OPC_VERIFY_AGG, "trusted", "infinity_bit_47", last, count, placement, "_busy")
        probes.record_length(txn.OPC_VERIFY_AGG, "4097", last, count, placement, "_busy")
        probes.record_key(txn.OPC_VERIFY_BATCH, "g1", "infinity_bit_24", last, count, placement, "_busy")
        probes.signature_of(txn.OPC_VERIFY_BATCH, "x_c0_above_p_72", placement, count, last, "_busy")
        probes.record_length(txn.OPC_VERIFY_BATCH, "ffff", last, count, placement, "_busy")


# PROBES AGAINST WRITES OF OTHER JOBS
def stall_write_cases(cases):
    """A HASH_G2 whose result crosses a 4 KiB boundary, a HASH_G1 and a HASH_G2 refused at
    admission for its DST slot, whose writes the probes meet, then one probe of each kind. The
    refused job reads nothing, so a held read of a probe cannot hold it back.
    Every deciding byte has more of its encoding or table after it, and the faults of the verify
    commands sit in record 0 of two."""
    case, _ = cases.hash_job("write_hash_g2_split")
    case.desc.out_addr = case.base + 0x3000 - txn.RESULT_BYTES // 2
    cases.close(case, Status.OK)
    hash_g1(cases, "write_hash_g1")
    cases.close(*cases.hash_job("write_bad_dst", dst_slot=cs.DST_UNCOMMITTED, expected=Status.BAD_DST))
    probes = StallProbes(cases, cases.build)
    probes.check("g1", "c_i_s", "15")
    probes.check("g2", "x_c1_above_p_24", "15")
    probes.record_length(txn.OPC_VERIFY_AGG, "4097", 0, 2, "15")
    probes.record_key(txn.OPC_VERIFY_AGG, "trusted", "x_above_p_47", 0, 2, "7")
    probes.record_key(txn.OPC_VERIFY_BATCH, "g1", "c_clear", 0, 2, "0")
    probes.record_length(txn.OPC_VERIFY_BATCH, "ffff", 0, 2, "15")


# NOT_ON_CURVE OF A TRUSTED KEY WITHOUT G1
NO_G1_BUSY_HASHES = 12
NO_G1_OFF_CURVE_RECORDS = {"last": txn.MAX_PAIRS - 1, "first": 0, "middle": txn.MAX_PAIRS // 2}


def affine_off_curve(cases):
    """An affine key encoding with flags clear and both coordinates below p, off the curve."""
    while True:
        key = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
        data = key[:95] + bytes([key[95] ^ 1])
        point = (int.from_bytes(data[:48], "big"), int.from_bytes(data[48:], "big"))
        if data[0] & enc.FLAG_MASK == 0 and max(point) < P and not G1.on_curve(point):
            return data


def no_g1_curve_cases(cases, places=tuple(NO_G1_OFF_CURVE_RECORDS), followers=True):
    """Busy HASH_G2 jobs, VERIFY_AGG jobs of 127 trusted keys with one key off the curve, and a job
    to follow them, of 127 valid trusted keys whose first message read fails."""
    affine = txn.KFMT_AFFINE_TRUSTED
    key_size = txn.G1_AFFINE_BYTES
    for k in range(NO_G1_BUSY_HASHES):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))
    for place in places:
        record = NO_G1_OFF_CURVE_RECORDS[place]
        case = cases.verify_agg(f"agg_off_curve_{place}", txn.MAX_PAIRS, kfmt=affine,
                                key_override={record: affine_off_curve(cases)})
        OFFENDING_AT[case.name] = case.base + cs.KEY_OFFSET + key_size * record + key_size - 1
        cases.close(case, Status.NOT_ON_CURVE)
    if not followers:
        return
    case = cases.verify_agg("agg_127_message_error", txn.MAX_PAIRS, kfmt=affine)
    case.memory.read_errors.append((cs.unpack_record(case, 0)[1], txn.BEAT_BYTES))
    cases.close(case, Status.BUS_ERROR)


# NOT_ON_CURVE IN EVERY COMMAND AND BUILD
CURVE_BUSY_HASHES = 12
CURVE_SHORT = 3
CURVE_PLACES = ("first", "middle", "last")


def curve_place(place, count):
    return {"first": 0, "middle": count // 2, "last": count - 1}[place]


def compressed_off_curve(cases, size, sign=False):
    rng = cases.rng
    flags = enc.FLAG_C | (enc.FLAG_S if sign else 0)
    if size == txn.G1_COMPRESSED_BYTES:
        return cn.raw_x_encoding([cn.g1_x_off_curve(rng)], flags)
    x = cn.g2_x_off_curve(rng)
    return cn.raw_x_encoding([x[1], x[0]], flags)


def curve_cases(cases, build="default", long=False):
    """Encodings off the curve in every command and input that the build takes, each named
    curve_<kind>_at_<place> and annotated with the last byte of the encoding. The short file puts
    the fault at each of three records and adds the last record of 127-record batches; the long
    file puts it first, in the middle and last of the longest list. Every job shares one valid
    signature where its own does not matter, so that the lists need no hashing."""
    compressed = txn.KFMT_COMPRESSED
    affine = txn.KFMT_AFFINE_TRUSTED
    signature = cases.valid_signature()
    for k in range(CURVE_BUSY_HASHES):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))

    def close(case, addr):
        OFFENDING_AT[case.name] = addr
        cases.close(case, Status.NOT_ON_CURVE)

    def check(kind, place, opcode, data, kfmt=0):
        case = cases.new(f"curve_{kind}_at_{place}", opcode, kfmt=kfmt)
        if opcode == txn.OPC_CHECK_G2:
            case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
            close(case, case.desc.sig_addr + len(data) - 1)
        else:
            case.desc.key_addr = case.put(cs.KEY_OFFSET, data)
            close(case, case.desc.key_addr + len(data) - 1)

    def key_size(kfmt):
        return txn.G1_AFFINE_BYTES if kfmt == affine else txn.G1_COMPRESSED_BYTES

    def bad_key(kfmt):
        return affine_off_curve(cases) if kfmt == affine else compressed_off_curve(cases, key_size(kfmt))

    def fast(kind, count, kfmt, record=None):
        place = f"count_{count}" if record is None else f"{record}_of_{count}"
        secrets = [cases.secret() for _ in range(count)]
        if record is None:
            case = cases.verify_fast(f"curve_{kind}_at_{place}", secrets, kfmt=kfmt,
                                     sig_override=compressed_off_curve(cases, txn.G2_COMPRESSED_BYTES))
            close(case, case.desc.sig_addr + txn.G2_COMPRESSED_BYTES - 1)
            return
        index = curve_place(record, count)
        case = cases.verify_fast(f"curve_{kind}_at_{place}", secrets, kfmt=kfmt, key_override={index: bad_key(kfmt)},
                                 sig_override=signature)
        close(case, case.desc.key_addr + key_size(kfmt) * (index + 1) - 1)

    def agg(kind, count, kfmt, record=None):
        place = f"count_{count}" if record is None else f"{record}_of_{count}"
        if record is None:
            case = cases.verify_agg(f"curve_{kind}_at_{place}", count, kfmt=kfmt,
                                    sig_override=compressed_off_curve(cases, txn.G2_COMPRESSED_BYTES))
            close(case, case.desc.sig_addr + txn.G2_COMPRESSED_BYTES - 1)
            return
        index = curve_place(record, count)
        case = cases.verify_agg(f"curve_{kind}_at_{place}", count, kfmt=kfmt, key_override={index: bad_key(kfmt)},
                                sig_override=signature)
        close(case, cs.unpack_record(case, index)[0] + key_size(kfmt) - 1)

    def batch(kind, count, kfmt, record, on_signature=False):
        index = curve_place(record, count)
        signatures = {k: signature for k in range(count)}
        keys = None
        if on_signature:
            signatures[index] = compressed_off_curve(cases, txn.G2_COMPRESSED_BYTES)
        else:
            keys = {index: bad_key(kfmt)}
        case = cases.verify_batch(f"curve_{kind}_at_{record}_of_{count}", count, kfmt=kfmt, key_override=keys,
                                  sig_override=signatures)
        fields = cs.unpack_batch_record(case, index)
        if on_signature:
            close(case, fields[3] + txn.G2_COMPRESSED_BYTES - 1)
        else:
            close(case, fields[0] + key_size(kfmt) - 1)

    if not long:
        if build != "no_g1":
            for place, sign, kfmt in (("s_clear", False, 0), ("s_set", True, 0), ("kfmt_1", False, affine)):
                check("check_g1_key", place, txn.OPC_CHECK_G1,
                      compressed_off_curve(cases, txn.G1_COMPRESSED_BYTES, sign), kfmt)
        for place, sign in (("s_clear", False), ("s_set", True)):
            check("check_g2_sig", place, txn.OPC_CHECK_G2, compressed_off_curve(cases, txn.G2_COMPRESSED_BYTES, sign))
    if build == "no_pairing":
        return

    count = txn.MAX_PAIRS if long else CURVE_SHORT
    if build == "no_g1":
        agg("agg_sig", count, affine)
        for record in CURVE_PLACES:
            agg("agg_affine_key", count, affine, record)
        return

    fast_count = txn.MAX_KEYS if long else CURVE_SHORT
    fast("fast_sig", fast_count, compressed)
    agg("agg_sig", count, compressed)
    for record in CURVE_PLACES:
        fast("fast_key", fast_count, compressed, record)
        fast("fast_affine_key", fast_count, affine, record)
        agg("agg_key", count, compressed, record)
        agg("agg_affine_key", count, affine, record)
        batch("batch_sig", count, compressed, record, on_signature=True)
        batch("batch_key", count, compressed, record)
        batch("batch_affine_key", count, affine, record)
    if not long:
        batch("batch_sig", txn.MAX_PAIRS, compressed, "last", on_signature=True)
        batch("batch_key", txn.MAX_PAIRS, compressed, "last")
        batch("batch_affine_key", txn.MAX_PAIRS, affine, "last")


def add_abort_points(path):
    """An abort_after line ahead of each spread case's end."""
    lines = []
    name = None
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == "case":
            name = words[2]
        if words == ["end"] and name in ABORT_AT:
            addr, reading, delay = ABORT_AT[name]
            lines.append(f"abort_after {addr:016x} {reading} {delay}")
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


# RESTART AGAINST ERROR RESPONSES
def restart_cases(cases):
    """Short CHECK_G2 jobs whose completion write or descriptor read fails, a job posted after
    each, and a CHECK_G2 that runs long enough to be in flight while running queues are
    restarted. Every descriptor is valid, so a failed fetch decides nothing from its first beat."""
    cases.close(bad_flags_check_g2(cases, "restart_bad_flags"), Status.BAD_FLAGS)
    cases.close(point_check(cases, "restart_infinity", txn.OPC_CHECK_G2, cn.INFINITY_G2), Status.INFINITY)
    cases.close(point_check(cases, "restart_follower", txn.OPC_CHECK_G2,
                            cn.with_flags(cases.valid_signature(), enc.FLAG_I)), Status.BAD_FLAGS)
    cases.close(point_check(cases, "restart_check_ok", txn.OPC_CHECK_G2, cases.valid_signature()), Status.OK)
    for k in range(4):
        if k % 2:
            cases.close(point_check(cases, f"restart_quick_{k}", txn.OPC_CHECK_G2, cn.INFINITY_G2), Status.INFINITY)
        else:
            cases.close(bad_flags_check_g2(cases, f"restart_quick_{k}"), Status.BAD_FLAGS)


def add_offending(path):
    """An offending line, the address of the deciding byte, ahead of each annotated case's end."""
    lines = []
    name = None
    encoding_addr = None
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == "case":
            name = words[2]
        if words and words[0] == "desc" and name in OFFENDING:
            desc = txn.Descriptor.unpack(bytes.fromhex(words[1])[::-1])
            encoding_addr = desc.sig_addr if desc.opcode == txn.OPC_CHECK_G2 else desc.key_addr
        if words == ["end"] and name in OFFENDING:
            lines.append(f"offending {encoding_addr + OFFENDING[name]:016x}")
        if words == ["end"] and name in OFFENDING_AT:
            lines.append(f"offending {OFFENDING_AT[name]:016x}")
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


# RING STRESS
# A pool of short descriptors for the random ring test, one tag each. Most are decided from the
# first 16 bytes of the ring entry or at admission, the checks with a bad encoding take a context
# and end within a few hundred cycles, and the valid checks and hashes run their field work.
RING_OPCODES_UNKNOWN = (0x00, 0x08, 0x09, 0x0F, 0x10, 0x3F, 0x40, 0x7F, 0x80, 0xC3, 0xFE, 0xFF)
RING_VERIFY = (txn.OPC_VERIFY_FAST, txn.OPC_VERIFY_AGG, txn.OPC_VERIFY_BATCH)


def ring_random_cases(cases):
    rng = cases.rng

    def descriptor(name, opcode, expected, **fields):
        case = cases.new(name, opcode, **fields)
        case.desc.msg_addr = case.base + cs.MSG_OFFSET
        case.desc.key_addr = case.base + cs.KEY_OFFSET
        case.desc.sig_addr = case.base + cs.SIG_OFFSET
        case.desc.out_addr = case.base + cs.OUT_OFFSET
        return cases.close(case, expected)

    def long_length():
        return rng.choice((4097, 4098, 0x1100, 0x8000, 0xFFFF, rng.randrange(4097, 0x10000)))

    def good_count(opcode):
        return rng.randrange(1, (txn.MAX_KEYS if opcode == txn.OPC_VERIFY_FAST else txn.MAX_PAIRS) + 1)

    def bad_count(opcode):
        top = txn.MAX_KEYS if opcode == txn.OPC_VERIFY_FAST else txn.MAX_PAIRS
        return rng.choice((0, top + 1, rng.randrange(top + 1, 0x10000), 0xFFFF))

    def bad_slot():
        return rng.choice((cs.DST_UNCOMMITTED, 4, 6, 7, 8, rng.randrange(9, 256)))

    for k in range(20):
        descriptor(f"ring_opcode_{k}", RING_OPCODES_UNKNOWN[k % len(RING_OPCODES_UNKNOWN)], Status.INVALID,
                   kfmt=rng.randrange(256), count=rng.randrange(0x10000), dst_slot=rng.randrange(256),
                   msg_len=rng.choice((0, 32, long_length())))
    for k in range(10):
        opcode = RING_VERIFY[k % 3]
        descriptor(f"ring_kfmt_{k}", opcode, Status.INVALID, kfmt=rng.randrange(2, 256), count=good_count(opcode),
                   dst_slot=rng.choice((cs.DST_MAIN, bad_slot())), msg_len=rng.choice((32, long_length())))
    for k in range(10):
        opcode = RING_VERIFY[k % 3]
        descriptor(f"ring_count_{k}", opcode, Status.INVALID, kfmt=rng.randrange(2), count=bad_count(opcode),
                   dst_slot=rng.choice((cs.DST_MAIN, bad_slot())), msg_len=rng.choice((32, long_length())))
    for k in range(14):
        opcode = (txn.OPC_HASH_G2, txn.OPC_HASH_G1, txn.OPC_VERIFY_FAST)[k % 3]
        descriptor(f"ring_length_{k}", opcode, Status.BAD_LENGTH, kfmt=rng.randrange(2), count=good_count(opcode),
                   dst_slot=rng.choice((cs.DST_MAIN, 2, bad_slot())), msg_len=long_length())
    for k in range(10):
        opcode = (txn.OPC_HASH_G2, txn.OPC_HASH_G1, txn.OPC_VERIFY_FAST, txn.OPC_VERIFY_AGG,
                  txn.OPC_VERIFY_BATCH)[k % 5]
        descriptor(f"ring_dst_{k}", opcode, Status.BAD_DST, kfmt=rng.randrange(2), count=good_count(opcode),
                   dst_slot=bad_slot(), msg_len=rng.randrange(4097))
    for k in range(4):
        case = cases.new(f"ring_no_seed_{k}", txn.OPC_VERIFY_BATCH, kfmt=rng.randrange(2),
                         count=good_count(txn.OPC_VERIFY_BATCH), dst_slot=rng.choice(sorted(cs.DST_TABLE)))
        case.desc.key_addr = case.base + cs.RECORD_OFFSET
        case.unseeded = True
        cases.close(case, Status.NO_SEED)

    # checks that end on their encoding
    for k in range(24):
        g2 = k % 2 == 0
        opcode = txn.OPC_CHECK_G2 if g2 else txn.OPC_CHECK_G1
        valid = valid_encoding(cases, opcode)
        coordinates = len(valid) // 48
        kind = k // 2 % 4
        if kind == 0:
            data, expected = cn.with_flags(valid, 0, enc.FLAG_C), Status.BAD_FLAGS
        elif kind == 1:
            data, expected = cn.with_flags(valid, enc.FLAG_I), Status.BAD_FLAGS
        elif kind == 2:
            words = [5] * coordinates
            words[rng.randrange(coordinates)] = rng.choice((P, P + 1, (1 << 381) - 1))
            data, expected = cn.raw_x_encoding(words, enc.FLAG_C), Status.X_OUT_OF_RANGE
        else:
            data, expected = (cn.INFINITY_G2 if g2 else cn.INFINITY_G1), Status.INFINITY
        cases.close(point_check(cases, f"ring_encoding_{k}", opcode, data, kfmt=rng.randrange(256),
                                count=rng.randrange(0x10000), msg_len=rng.randrange(0x10000),
                                dst_slot=rng.randrange(256)), expected)

    # checks and hashes that run their field work
    for k in range(16):
        opcode = txn.OPC_CHECK_G2 if k % 2 == 0 else txn.OPC_CHECK_G1
        cases.close(point_check(cases, f"ring_check_{k}", opcode, valid_encoding(cases, opcode)), Status.OK)
    for k in range(3):
        cases.close(*cases.hash_job(f"ring_hash_g2_{k}", msg_len=rng.randrange(1, 64)))
        hash_g1(cases, f"ring_hash_g1_{k}", msg_len=rng.randrange(1, 64))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 dv/tb/gen_cases.py")
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="+", metavar="FILE", help="write only these case files")
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    command = f"python3 dv/tb/gen_cases.py --out {args.out} --seed {args.seed}"

    lists = [
        ("top_hash.cases", cs.CaseList(args.seed), hash_cases),
        ("top_validate.cases", cs.CaseList(args.seed + 1), validate_cases),
        ("top_unlocked.cases", cs.CaseList(args.seed + 2, consts_locked=False), unlocked_cases),
        ("top_filler.cases", cs.CaseList(args.seed + 3), lambda c: filler_cases(c, 256)),
        ("top_batch.cases", cs.CaseList(args.seed + 4), lambda c: cs.hash_batch_cases(c, 256)),
        ("top_no_pairing.cases", cs.CaseList(args.seed + 5, build="no_pairing"), no_pairing_cases),
        ("top_check_g2.cases", cs.CaseList(args.seed + 6), check_g2_cases),
        ("top_check_g1.cases", cs.CaseList(args.seed + 7), check_g1_cases),
        ("top_reset.cases", cs.CaseList(args.seed + 8), reset_cases),
        ("top_verify.cases", cs.CaseList(args.seed + 9), verify_cases),
        ("top_verify_agg_127.cases", cs.CaseList(args.seed + 10), verify_agg_127_cases),
        ("top_mix.cases", cs.CaseList(args.seed + 11), lambda c: mix_cases(c, 96)),
        ("top_no_g1.cases", cs.CaseList(args.seed + 12, build="no_g1"), no_g1_cases),
        ("top_verify_latency.cases", cs.CaseList(args.seed + 13), verify_latency_cases),
        ("top_robust.cases", cs.CaseList(args.seed + 4),
         lambda c: (cs.hash_batch_cases(c, 256), robust_cases(c, 256))),
        ("top_sign.cases", cs.CaseList(args.seed + 14), sign_cases),
        ("top_reuse.cases", cs.CaseList(args.seed + 15), reuse_cases),
        ("top_stale_pair.cases", cs.CaseList(args.seed + 16), stale_pair_cases),
        ("top_pool.cases", cs.CaseList(args.seed + 17), pool_cases),
        ("top_rewrite.cases", cs.CaseList(args.seed + 18), rewrite_cases),
        ("top_abort_verify.cases", cs.CaseList(args.seed + 19), abort_verify_cases),
        ("top_abort_pool.cases", cs.CaseList(args.seed + 20), abort_pool_cases),
        ("top_abort_pairing.cases", cs.CaseList(args.seed + 21), abort_pairing_cases),
        ("top_abort_agg_wait.cases", cs.CaseList(args.seed + 22), abort_agg_wait_cases),
        ("top_abort_transport.cases", cs.CaseList(args.seed + 22), abort_transport_cases),
        ("top_hash_g1.cases", cs.CaseList(args.seed + 23), hash_g1_cases),
        ("top_hash_g1_mix.cases", cs.CaseList(args.seed + 24), hash_g1_mix_cases),
        ("top_hash_g1_consts.cases", cs.CaseList(args.seed + 25),
         lambda c: hash_g1_consts_cases(c, out / "loaded_consts.hex")),
        ("top_batch_g1.cases", cs.CaseList(args.seed + 26), lambda c: cs.hash_g1_batch_cases(c, 256)),
        ("top_batch_verify.cases", cs.CaseList(args.seed + 27), batch_cases),
        ("top_batch_rejections.cases", cs.CaseList(args.seed + 28), batch_rejection_cases),
        ("top_batch_seed.cases", cs.CaseList(args.seed + 29), batch_seed_cases),
        ("top_batch_no_pairing.cases", cs.CaseList(args.seed + 30, build="no_pairing"), batch_absent_cases),
        ("top_batch_no_g1.cases", cs.CaseList(args.seed + 31, build="no_g1"), batch_absent_cases),
        ("top_batch_127.cases", cs.CaseList(args.seed + 32), batch_127_cases),
        ("top_drain_idle.cases", cs.CaseList(args.seed + 33), drain_cases),
        ("top_batch_uninst_race.cases", cs.CaseList(args.seed + 34), uninstantiate_race_cases),
        ("top_stall_reject.cases", cs.CaseList(args.seed + 33), stall_reject_cases),
        ("top_admission_race.cases", cs.CaseList(args.seed + 37), admission_race_cases),
        ("top_stall_reject_no_pairing.cases", cs.CaseList(args.seed + 34, build="no_pairing"),
         lambda c: stall_reject_cases(c, verify=False)),
        ("top_no_g1_curve.cases", cs.CaseList(args.seed + 35, build="no_g1"), no_g1_curve_cases),
        ("top_no_g1_curve_default.cases", cs.CaseList(args.seed + 36),
         lambda c: no_g1_curve_cases(c, ("last",), followers=False)),
        ("top_drain_ports.cases", cs.CaseList(args.seed + 37), drain_port_cases),
        ("top_drain_ports_no_g1.cases", cs.CaseList(args.seed + 38, build="no_g1"), drain_port_cases),
        ("top_drain_ports_no_pairing.cases", cs.CaseList(args.seed + 39, build="no_pairing"), drain_port_cases),
        ("top_curve.cases", cs.CaseList(args.seed + 37), curve_cases),
        ("top_curve_no_pairing.cases", cs.CaseList(args.seed + 38, build="no_pairing"),
         lambda c: curve_cases(c, "no_pairing")),
        ("top_curve_no_g1.cases", cs.CaseList(args.seed + 39, build="no_g1"), lambda c: curve_cases(c, "no_g1")),
        ("top_curve_long.cases", cs.CaseList(args.seed + 40), lambda c: curve_cases(c, long=True)),
        ("top_curve_no_g1_long.cases", cs.CaseList(args.seed + 41, build="no_g1"),
         lambda c: curve_cases(c, "no_g1", long=True)),
        ("top_stall_probe.cases", cs.CaseList(args.seed + 37), stall_probe_cases),
        ("top_stall_probe_no_g1.cases", cs.CaseList(args.seed + 38, build="no_g1"), stall_probe_cases),
        ("top_stall_probe_no_pairing.cases", cs.CaseList(args.seed + 42, build="no_pairing"), stall_probe_cases),
        ("top_stall_desc.cases", cs.CaseList(args.seed + 39), stall_descriptor_cases),
        ("top_stall_desc_no_g1.cases", cs.CaseList(args.seed + 40, build="no_g1"), stall_descriptor_cases),
        ("top_stall_busy.cases", cs.CaseList(args.seed + 41), stall_busy_cases),
        ("top_stall_write.cases", cs.CaseList(args.seed + 42), stall_write_cases),
        ("top_restart.cases", cs.CaseList(args.seed + 43), restart_cases),
        ("top_restart_no_g1.cases", cs.CaseList(args.seed + 45, build="no_g1"), restart_cases),
        ("top_restart_no_pairing.cases", cs.CaseList(args.seed + 46, build="no_pairing"), restart_cases),
        ("top_ring_random.cases", cs.CaseList(args.seed + 44), ring_random_cases),
    ]
    for name, cases, fill in lists:
        if args.only and name not in args.only:
            continue
        ABORT_AT.clear()  # case names repeat across files, the abort points do not
        fill(cases)
        path = out / name
        cs.write_case_file(path, cases, command)
        lines = path.read_text().split("\n", 1)
        path.write_text(f"// generated by {command}\n" + lines[1])
        add_offending(path)
        add_rewrites(path)
        add_abort_points(path)
        add_table_settings(path)
        print(f"{name}: {len(cases.cases)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
