import argparse
import pathlib
import random
import sys

from . import consts as cs
from . import corners as cn
from . import drbg as hd
from . import encoding as enc
from . import field as fd
from . import hash_to_curve as h2c
from . import pairing as pr
from . import txn
from .curve import E2, G1, G1_GEN, G2_GEN, g2_clear_cofactor
from .encoding import Status
from .field import P, R_ORDER
from .txn import Descriptor, HostMemory

REGION_BASE = 0x8000_0000
REGION_BYTES = 0x10_0000
SIG_OFFSET = 0x0
OUT_OFFSET = 0x100
MSG_OFFSET = 0x1000
KEY_OFFSET = 0x4000
RECORD_OFFSET = 0x8000
PAIR_MSG_OFFSET = 0x10000
PAIR_MSG_STRIDE = 0x40
BATCH_SIG_OFFSET = 0x40000

# Seed that a test instantiates the DRBG with before its VERIFY_BATCH jobs. Printable, so that
# the testbench can hold it in a string.
BATCH_ENTROPY = b"Hodder-BLS batch scalar entropy!"
BATCH_NONCE = b"batch nonce 0001"

DST_TABLE = {
    0: b"H",
    1: b"BLS_SIG_BLS12381G2_XMD:SHA-256_SSWU_RO_NUL_",
    2: bytes((7 * k + 3) & 0xFF for k in range(255)),
    5: b"HODDER-BLS-MODEL-DST-0123456789abcdefghijklmnopqrstuvwxyzABCDEFG",
}
DST_MAIN = 1
DST_UNCOMMITTED = 3

# CASE BUILDER


class Case:
    def __init__(self, index, name, opcode, **fields):
        self.index = index
        self.name = name
        self.base = REGION_BASE + index * REGION_BYTES
        self.memory = HostMemory()
        fields.setdefault("dst_slot", DST_MAIN)
        self.desc = Descriptor(opcode=opcode, tag=index & 0xFF, **fields)
        self.outcome = None
        self.seed = None  # DRBG seed of a VERIFY_BATCH, (entropy, nonce), None for the list's own
        self.unseeded = False  # VERIFY_BATCH with the DRBG not instantiated

    def put(self, offset, data):
        self.memory.write(self.base + offset, data)
        return self.base + offset


class CaseList:
    def __init__(self, seed, consts_locked=True, build="default"):
        self.rng = random.Random(seed)
        self.cases = []
        self.consts_locked = consts_locked
        self.build = build
        self.table = cs.derive()
        self.seed = (BATCH_ENTROPY, BATCH_NONCE)

    def new(self, name, opcode, **fields):
        case = Case(len(self.cases), name, opcode, **fields)
        self.cases.append(case)
        return case

    def scalars(self, case):
        """A VERIFY_BATCH case runs as the first job after an INSTANTIATE with its seed."""
        if case.desc.opcode != txn.OPC_VERIFY_BATCH or case.unseeded:
            return None
        drbg = hd.HashDrbg()
        drbg.instantiate(*(case.seed or self.seed))
        return drbg

    def close(self, case, expected=None):
        case.outcome = txn.run_job(case.desc, case.memory, DST_TABLE, self.consts_locked, self.table, self.build,
                                   scalars=self.scalars(case))
        if expected is not None and case.outcome.status != expected:
            raise AssertionError(
                f"case {case.name}: model gives {case.outcome.status_name}, list expects {Status.NAMES[expected]}")
        return case

    # INPUT BUILDERS

    def secret(self):
        return self.rng.randrange(1, R_ORDER)

    def message(self, length):
        return bytes(self.rng.randrange(256) for _ in range(length))

    def hash_job(self, name, msg_len=32, expected=Status.OK, msg_shift=0, dst_slot=DST_MAIN, **fields):
        case = self.new(name, txn.OPC_HASH_G2, msg_len=msg_len, dst_slot=dst_slot, **fields)
        msg = self.message(min(msg_len, txn.MSG_MAX_BYTES + 1))
        case.desc.msg_addr = case.put(MSG_OFFSET + msg_shift, msg)
        case.desc.out_addr = case.base + OUT_OFFSET
        return case, expected

    def key_bytes(self, point, kfmt):
        return enc.g1_uncompressed(point) if kfmt == txn.KFMT_AFFINE_TRUSTED else enc.g1_compress(point)

    def verify_fast(self, name, secrets, kfmt=txn.KFMT_COMPRESSED, msg_len=32, key_override=None,
                    sig_override=None, sig_secret_delta=0):
        case = self.new(name, txn.OPC_VERIFY_FAST, kfmt=kfmt, count=len(secrets), msg_len=msg_len)
        msg = self.message(min(msg_len, txn.MSG_MAX_BYTES + 1))
        case.desc.msg_addr = case.put(MSG_OFFSET, msg)
        size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
        table = b""
        for k, s in enumerate(secrets):
            data = self.key_bytes(G1.mul(G1_GEN, s), kfmt)
            if key_override and k in key_override:
                data = key_override[k]
            table += data
        assert len(table) == size * len(secrets)
        case.desc.key_addr = case.put(KEY_OFFSET, table)
        if sig_override is None:
            hashed = h2c.hash_to_g2(msg[:msg_len], DST_TABLE[DST_MAIN], self.table)
            signature = E2.mul(hashed, (sum(secrets) + sig_secret_delta) % R_ORDER)
            sig_override = enc.g2_compress(signature)
        case.desc.sig_addr = case.put(SIG_OFFSET, sig_override)
        return case

    def verify_agg(self, name, count, kfmt=txn.KFMT_COMPRESSED, record_override=None, key_override=None,
                   sig_override=None, swap_messages=False, msg_len=32, secrets=None, messages=None, signed=None):
        """A VERIFY_AGG job. secrets and messages fill the records, and signed, a list of
        (secret, message), is what the signature covers (the records by default)."""
        case = self.new(name, txn.OPC_VERIFY_AGG, kfmt=kfmt, count=count)
        records = b""
        messages = messages or [self.message(msg_len) for _ in range(count)]
        secrets = secrets or [self.secret() for _ in range(count)]
        if signed is None:
            signed = [(secrets[k], messages[(k + 1) % count] if swap_messages else messages[k]) for k in range(count)]
        key_size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
        stride = max(PAIR_MSG_STRIDE, -(-max(len(m) for m in messages) // 16) * 16)
        for k in range(count):
            key_data = self.key_bytes(G1.mul(G1_GEN, secrets[k]), kfmt)
            if key_override and k in key_override:
                key_data = key_override[k]
            key_addr = case.put(KEY_OFFSET + key_size * k, key_data)
            msg_addr = case.put(PAIR_MSG_OFFSET + stride * k, messages[k])
            length = len(messages[k])
            if record_override and k in record_override:
                length = record_override[k]
            records += txn.pack_pair_record(key_addr, msg_addr, length)
        case.desc.key_addr = case.put(RECORD_OFFSET, records)
        if sig_override is None:
            signature = None
            for secret, message in signed:
                hashed = h2c.hash_to_g2(message, DST_TABLE[DST_MAIN], self.table)
                signature = E2.add(signature, E2.mul(hashed, secret))
            sig_override = enc.g2_compress(signature)
        case.desc.sig_addr = case.put(SIG_OFFSET, sig_override)
        return case

    def verify_batch(self, name, count, kfmt=txn.KFMT_COMPRESSED, secrets=None, messages=None, msg_len=32,
                     key_override=None, sig_override=None, record_override=None, signed=None):
        """A VERIFY_BATCH job, each record signed over its own message by its own key. signed
        maps a record to the (secret, message) that its signature covers instead, and the
        overrides replace a record's key or signature bytes or its message length."""
        case = self.new(name, txn.OPC_VERIFY_BATCH, kfmt=kfmt, count=count)
        messages = messages or [self.message(msg_len) for _ in range(count)]
        secrets = secrets or [self.secret() for _ in range(count)]
        key_size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
        stride = max(PAIR_MSG_STRIDE, -(-max(len(m) for m in messages) // 16) * 16)
        records = b""
        for k in range(count):
            key_data = self.key_bytes(G1.mul(G1_GEN, secrets[k]), kfmt)
            if key_override and k in key_override:
                key_data = key_override[k]
            key_addr = case.put(KEY_OFFSET + key_size * k, key_data)
            msg_addr = case.put(PAIR_MSG_OFFSET + stride * k, messages[k])
            if sig_override and k in sig_override:
                sig_data = sig_override[k]
            else:
                secret, message = (signed or {}).get(k, (secrets[k], messages[k]))
                hashed = h2c.hash_to_g2(message, DST_TABLE[DST_MAIN], self.table)
                sig_data = enc.g2_compress(E2.mul(hashed, secret))
            sig_addr = case.put(BATCH_SIG_OFFSET + txn.G2_COMPRESSED_BYTES * k, sig_data)
            length = len(messages[k])
            if record_override and k in record_override:
                length = record_override[k]
            records += txn.pack_batch_record(key_addr, msg_addr, length, sig_addr)
        case.desc.key_addr = case.put(RECORD_OFFSET, records)
        return case

    def valid_signature(self):
        return enc.g2_compress(E2.mul(h2c.hash_to_g2(b"x", b"y", self.table), self.secret()))

# DIRECTED LIST


def directed_cases(cases):
    rng = cases.rng
    ok = Status.OK

    # HASH_G2
    for length in (32, 0, 1, 55, 56, 63, 64, 119, 120, 4096):
        cases.close(*cases.hash_job(f"hash_len_{length}", msg_len=length))
    cases.close(*cases.hash_job("hash_unaligned_msg", msg_len=33, msg_shift=3))
    for slot in (0, 2, 5):
        cases.close(*cases.hash_job(f"hash_dst_slot_{slot}", dst_slot=slot))
    cases.close(*cases.hash_job("hash_len_4097", msg_len=4097, expected=Status.BAD_LENGTH))
    cases.close(*cases.hash_job("hash_dst_uncommitted", dst_slot=DST_UNCOMMITTED, expected=Status.BAD_DST))
    cases.close(*cases.hash_job("hash_dst_slot_9", dst_slot=9, expected=Status.BAD_DST))
    case, _ = cases.hash_job("hash_msg_read_error", msg_len=100)
    case.memory.read_errors.append((case.desc.msg_addr + 96, 4))
    cases.close(case, Status.BUS_ERROR)
    case, _ = cases.hash_job("hash_result_write_error")
    case.memory.write_errors.append((case.desc.out_addr + 176, 16))
    cases.close(case, Status.BUS_ERROR)
    for opcode in (0x00, 0x07, 0xFF):
        case = cases.new(f"opcode_{opcode:02x}", opcode, msg_len=32)
        cases.close(case, Status.INVALID)

    # CHECK_G1
    def check_g1(name, data, expected):
        case = cases.new(name, txn.OPC_CHECK_G1)
        case.desc.key_addr = case.put(KEY_OFFSET, data)
        cases.close(case, expected)

    key = G1.mul(G1_GEN, cases.secret())
    negated = G1.neg(key)
    check_g1("g1_valid", enc.g1_compress(key), ok)
    check_g1("g1_valid_other_sign", enc.g1_compress(negated), ok)
    check_g1("g1_generator", enc.g1_compress(G1_GEN), ok)
    check_g1("g1_infinity", cn.INFINITY_G1, Status.INFINITY)
    check_g1("g1_infinity_sign_set", cn.with_flags(cn.INFINITY_G1, enc.FLAG_S), Status.BAD_FLAGS)
    check_g1("g1_infinity_last_bit", cn.INFINITY_G1[:47] + b"\x01", Status.BAD_FLAGS)
    check_g1("g1_infinity_x_bit", cn.with_flags(cn.INFINITY_G1, 0x10), Status.BAD_FLAGS)
    check_g1("g1_compression_clear", cn.with_flags(enc.g1_compress(key), 0, enc.FLAG_C), Status.BAD_FLAGS)
    check_g1("g1_x_equal_p", cn.raw_x_encoding([P], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check_g1("g1_x_p_plus_1", cn.raw_x_encoding([P + 1], enc.FLAG_C | enc.FLAG_S), Status.X_OUT_OF_RANGE)
    check_g1("g1_x_all_ones", cn.raw_x_encoding([(1 << 381) - 1], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check_g1("g1_x_p_minus_1", cn.raw_x_encoding([P - 1], enc.FLAG_C), None)
    check_g1("g1_not_on_curve", cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C), Status.NOT_ON_CURVE)
    check_g1("g1_x_zero_order_3", enc.g1_compress(cn.G1_ORDER3), Status.NOT_IN_SUBGROUP)
    check_g1("g1_outside_subgroup", enc.g1_compress(cn.g1_outside_subgroup(rng)), Status.NOT_IN_SUBGROUP)
    order_11, _ = cn.g1_torsion_point(11, rng)
    check_g1("g1_order_11", enc.g1_compress(order_11), Status.NOT_IN_SUBGROUP)
    check_g1("g1_order_3_plus_generator", enc.g1_compress(G1.add(cn.G1_ORDER3, G1_GEN)), Status.NOT_IN_SUBGROUP)

    # CHECK_G2
    def check_g2(name, data, expected):
        case = cases.new(name, txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(SIG_OFFSET, data)
        cases.close(case, expected)

    sig_point = enc.decode_g2_signature(cases.valid_signature())
    check_g2("g2_valid", enc.g2_compress(sig_point), ok)
    check_g2("g2_valid_other_sign", enc.g2_compress(E2.neg(sig_point)), ok)
    check_g2("g2_infinity", cn.INFINITY_G2, Status.INFINITY)
    check_g2("g2_infinity_sign_set", cn.with_flags(cn.INFINITY_G2, enc.FLAG_S), Status.BAD_FLAGS)
    check_g2("g2_infinity_last_bit", cn.INFINITY_G2[:95] + b"\x80", Status.BAD_FLAGS)
    check_g2("g2_compression_clear", cn.with_flags(enc.g2_compress(sig_point), 0, enc.FLAG_C), Status.BAD_FLAGS)
    check_g2("g2_x_c1_equal_p", cn.raw_x_encoding([P, 5], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check_g2("g2_x_c0_equal_p", cn.raw_x_encoding([5, P], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    x = cn.g2_x_off_curve(rng)
    check_g2("g2_not_on_curve", cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C), Status.NOT_ON_CURVE)
    check_g2("g2_outside_subgroup", enc.g2_compress(cn.g2_outside_subgroup(rng)), Status.NOT_IN_SUBGROUP)
    check_g2("g2_order_13", enc.g2_compress(cn.g2_of_order(13, rng)), Status.NOT_IN_SUBGROUP)

    # VERIFY_FAST
    secrets = [cases.secret() for _ in range(64)]
    cases.close(cases.verify_fast("fast_1_key", secrets[:1]), ok)
    cases.close(cases.verify_fast("fast_64_keys", secrets), ok)
    cases.close(cases.verify_fast("fast_64_affine_keys", secrets, kfmt=txn.KFMT_AFFINE_TRUSTED), ok)
    repeated = [secrets[0]] * 128
    cases.close(cases.verify_fast("fast_one_key_128_times", repeated), ok)
    cases.close(cases.verify_fast("fast_128_distinct_keys", [cases.secret() for _ in range(128)]), ok)
    cases.close(cases.verify_fast("fast_msg_len_0", secrets[:4], msg_len=0), ok)
    cases.close(cases.verify_fast("fast_msg_len_4096", secrets[:4], msg_len=4096), ok)
    cases.close(cases.verify_fast("fast_wrong_signature", secrets[:8], sig_secret_delta=1), Status.INVALID)
    s = secrets[1]
    cases.close(cases.verify_fast("fast_opposite_keys_infinity_signature", [s, R_ORDER - s]), Status.INFINITY)
    cases.close(cases.verify_fast("fast_opposite_affine_keys_infinity_signature", [s, R_ORDER - s],
                                  kfmt=txn.KFMT_AFFINE_TRUSTED), Status.INFINITY)
    cases.close(cases.verify_fast("fast_infinity_signature", secrets[:4], sig_override=cn.INFINITY_G2),
                Status.INFINITY)
    cases.close(cases.verify_fast("fast_infinity_key", secrets[:4], key_override={2: cn.INFINITY_G1}),
                Status.INFINITY)
    cases.close(cases.verify_fast("fast_key_order_3", secrets[:4],
                                  key_override={3: enc.g1_compress(cn.G1_ORDER3)}), Status.NOT_IN_SUBGROUP)
    cases.close(cases.verify_fast("fast_key_x_equal_p", secrets[:4],
                                  key_override={1: cn.raw_x_encoding([P], enc.FLAG_C)}), Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_fast("fast_key_bad_flags", secrets[:4],
                                  key_override={0: cn.with_flags(cn.INFINITY_G1, enc.FLAG_S)}), Status.BAD_FLAGS)
    affine_key = enc.g1_uncompressed(G1.mul(G1_GEN, secrets[5]))
    cases.close(cases.verify_fast("fast_affine_key_off_curve", secrets[:6], kfmt=txn.KFMT_AFFINE_TRUSTED,
                                  key_override={5: affine_key[:95] + bytes([affine_key[95] ^ 1])}),
                Status.NOT_ON_CURVE)
    cases.close(cases.verify_fast("fast_affine_key_c_set", secrets[:6], kfmt=txn.KFMT_AFFINE_TRUSTED,
                                  key_override={4: cn.with_flags(affine_key, enc.FLAG_C)}), Status.BAD_FLAGS)
    cases.close(cases.verify_fast("fast_signature_outside_subgroup", secrets[:2],
                                  sig_override=enc.g2_compress(cn.g2_outside_subgroup(rng))),
                Status.NOT_IN_SUBGROUP)
    cases.close(cases.verify_fast("fast_signature_x_equal_p", secrets[:2],
                                  sig_override=cn.raw_x_encoding([P, 0], enc.FLAG_C)), Status.X_OUT_OF_RANGE)
    case = cases.verify_fast("fast_key_table_last_beat_error", secrets)
    case.memory.read_errors.append((case.desc.key_addr + 64 * 48 - 16, 16))
    cases.close(case, Status.BUS_ERROR)
    case = cases.verify_fast("fast_count_0", secrets[:1])
    case.desc.count = 0
    cases.close(case, Status.INVALID)
    case = cases.verify_fast("fast_count_129", secrets[:1])
    case.desc.count = 129
    cases.close(case, Status.INVALID)
    case = cases.verify_fast("fast_kfmt_2", secrets[:1])
    case.desc.kfmt = 2
    cases.close(case, Status.INVALID)
    case = cases.verify_fast("fast_msg_len_4097", secrets[:1], msg_len=4097)
    cases.close(case, Status.BAD_LENGTH)
    fast_extra_cases(cases, secrets)

    # VERIFY_AGG
    cases.close(cases.verify_agg("agg_1_pair", 1), ok)
    cases.close(cases.verify_agg("agg_16_pairs", 16), ok)
    cases.close(cases.verify_agg("agg_16_pairs_affine", 16, kfmt=txn.KFMT_AFFINE_TRUSTED), ok)
    cases.close(cases.verify_agg("agg_127_pairs", 127), ok)
    cases.close(cases.verify_agg("agg_swapped_messages", 4, swap_messages=True), Status.INVALID)
    cases.close(cases.verify_agg("agg_infinity_signature", 4, sig_override=cn.INFINITY_G2), Status.INFINITY)
    cases.close(cases.verify_agg("agg_infinity_key", 4, key_override={1: cn.INFINITY_G1}), Status.INFINITY)
    cases.close(cases.verify_agg("agg_key_outside_subgroup", 4,
                                 key_override={2: enc.g1_compress(cn.g1_outside_subgroup(rng))}),
                Status.NOT_IN_SUBGROUP)
    cases.close(cases.verify_agg("agg_record_msg_len_4097", 4, record_override={3: 4097}), Status.BAD_LENGTH)
    case = cases.verify_agg("agg_count_128", 1)
    case.desc.count = 128
    cases.close(case, Status.INVALID)
    agg_extra_cases(cases)
    fast_aggregate_infinity_cases(cases, secrets)


def fast_aggregate_infinity_cases(cases, secrets):
    """Keys of the subgroup that sum to infinity, under a signature of another secret, so that the
    job gets past its signature and ends on the aggregate."""
    s, t = secrets[1], secrets[2]
    for name, keys, kfmt in (("fast_keys_sum_to_infinity", [s, R_ORDER - s], txn.KFMT_COMPRESSED),
                             ("fast_keys_sum_to_infinity_affine", [s, R_ORDER - s], txn.KFMT_AFFINE_TRUSTED),
                             ("fast_three_keys_sum_to_infinity", [s, t, (-s - t) % R_ORDER], txn.KFMT_COMPRESSED)):
        case = cases.close(cases.verify_fast(name, keys, kfmt=kfmt, sig_secret_delta=cases.secret()),
                           Status.INFINITY)
        if not case.outcome.reason.startswith("key aggregate"):
            raise AssertionError(f"case {name} ends on {case.outcome.reason}, not on the aggregate")


def _flip_byte(case, addr):
    case.memory.write(addr, bytes([case.memory.read(addr, 1)[0] ^ 0x01]))


def _affine_raw(x, y):
    return x.to_bytes(48, "big") + y.to_bytes(48, "big")


def fast_extra_cases(cases, secrets):
    rng = cases.rng
    ok = Status.OK
    affine = txn.KFMT_AFFINE_TRUSTED
    key_point = G1.mul(G1_GEN, secrets[3])
    sig_point = enc.decode_g2_signature(cases.valid_signature())
    g2_x = cn.g2_x_off_curve(rng)

    # wrong inputs that parse
    case = cases.verify_fast("fast_wrong_message", secrets[:4])
    _flip_byte(case, case.desc.msg_addr + 5)
    cases.close(case, Status.INVALID)
    case = cases.verify_fast("fast_negated_signature", secrets[:4])
    good = enc.decode_g2_signature(case.memory.read(case.desc.sig_addr, txn.G2_COMPRESSED_BYTES))
    case.memory.write(case.desc.sig_addr, enc.g2_compress(E2.neg(good)))
    cases.close(case, Status.INVALID)
    cases.close(cases.verify_fast("fast_signature_missing_one_key", secrets[:4],
                                  sig_secret_delta=R_ORDER - secrets[0]), Status.INVALID)

    # aggregate corners
    s = secrets[6]
    cases.close(cases.verify_fast("fast_partial_sum_infinity", [s, R_ORDER - s, secrets[7]]), ok)
    cases.close(cases.verify_fast("fast_key_and_its_double", [s, 2 * s % R_ORDER]), ok)
    cases.close(cases.verify_fast("fast_three_keys_infinity_signature", [s, secrets[7], (-s - secrets[7]) % R_ORDER]),
                Status.INFINITY)
    order3 = enc.g1_uncompressed(cn.G1_ORDER3)
    cases.close(cases.verify_fast("fast_affine_order_3_keys_sum_to_infinity", secrets[:3], kfmt=affine,
                                  key_override={0: order3, 1: order3, 2: order3}), Status.INFINITY)
    cases.close(cases.verify_fast("fast_affine_key_outside_subgroup", secrets[:3], kfmt=affine,
                                  key_override={1: enc.g1_uncompressed(cn.g1_outside_subgroup(rng))}),
                Status.INVALID)
    cases.close(cases.verify_fast("fast_affine_key_order_3", secrets[:3], kfmt=affine, key_override={2: order3}),
                Status.INVALID)

    # key rejections
    cases.close(cases.verify_fast("fast_key_not_on_curve", secrets[:4],
                                  key_override={2: cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)}),
                Status.NOT_ON_CURVE)
    cases.close(cases.verify_fast("fast_key_outside_subgroup", secrets[:4],
                                  key_override={0: enc.g1_compress(cn.g1_outside_subgroup(rng))}),
                Status.NOT_IN_SUBGROUP)
    order_11, _ = cn.g1_torsion_point(11, rng)
    cases.close(cases.verify_fast("fast_key_order_11", secrets[:4], key_override={1: enc.g1_compress(order_11)}),
                Status.NOT_IN_SUBGROUP)
    cases.close(cases.verify_fast("fast_key_compression_clear", secrets[:4],
                                  key_override={3: cn.with_flags(enc.g1_compress(key_point), 0, enc.FLAG_C)}),
                Status.BAD_FLAGS)
    cases.close(cases.verify_fast("fast_affine_key_x_equal_p", secrets[:4], kfmt=affine,
                                  key_override={1: _affine_raw(P, key_point[1])}), Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_fast("fast_affine_key_y_equal_p", secrets[:4], kfmt=affine,
                                  key_override={1: _affine_raw(key_point[0], P)}), Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_fast("fast_affine_key_infinity", secrets[:4], kfmt=affine,
                                  key_override={3: enc.g1_uncompressed(None)}), Status.INFINITY)
    cases.close(cases.verify_fast("fast_affine_key_s_set", secrets[:4], kfmt=affine,
                                  key_override={0: cn.with_flags(enc.g1_uncompressed(key_point), enc.FLAG_S)}),
                Status.BAD_FLAGS)

    # signature rejections
    cases.close(cases.verify_fast("fast_signature_compression_clear", secrets[:2],
                                  sig_override=cn.with_flags(enc.g2_compress(sig_point), 0, enc.FLAG_C)),
                Status.BAD_FLAGS)
    cases.close(cases.verify_fast("fast_signature_infinity_sign_set", secrets[:2],
                                  sig_override=cn.with_flags(cn.INFINITY_G2, enc.FLAG_S)), Status.BAD_FLAGS)
    cases.close(cases.verify_fast("fast_signature_x_c0_equal_p", secrets[:2],
                                  sig_override=cn.raw_x_encoding([0, P], enc.FLAG_C)), Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_fast("fast_signature_not_on_curve", secrets[:2],
                                  sig_override=cn.raw_x_encoding([g2_x[1], g2_x[0]], enc.FLAG_C)),
                Status.NOT_ON_CURVE)
    cases.close(cases.verify_fast("fast_signature_order_13", secrets[:2],
                                  sig_override=enc.g2_compress(cn.g2_of_order(13, rng))), Status.NOT_IN_SUBGROUP)

    # descriptor and bus
    for name, slot in (("fast_dst_uncommitted", DST_UNCOMMITTED), ("fast_dst_slot_9", 9)):
        case = cases.verify_fast(name, secrets[:1])
        case.desc.dst_slot = slot
        cases.close(case, Status.BAD_DST)
    case = cases.verify_fast("fast_msg_read_error", secrets[:2], msg_len=100)
    case.memory.read_errors.append((case.desc.msg_addr + 80, 4))
    cases.close(case, Status.BUS_ERROR)
    case = cases.verify_fast("fast_signature_read_error", secrets[:2])
    case.memory.read_errors.append((case.desc.sig_addr + 80, 16))
    cases.close(case, Status.BUS_ERROR)


def agg_extra_cases(cases):
    rng = cases.rng
    ok = Status.OK
    affine = txn.KFMT_AFFINE_TRUSTED
    secret = cases.secret
    a, b, c = secret(), secret(), secret()
    m0, m1, m2 = (cases.message(32) for _ in range(3))
    key_point = G1.mul(G1_GEN, a)
    sig_point = enc.decode_g2_signature(cases.valid_signature())
    g2_x = cn.g2_x_off_curve(rng)
    order3 = enc.g1_uncompressed(cn.G1_ORDER3)

    # wrong inputs that parse
    case = cases.verify_agg("agg_wrong_message", 3, secrets=[a, b, c], messages=[m0, m1, m2])
    _flip_byte(case, unpack_record(case, 1)[1] + 7)
    cases.close(case, Status.INVALID)
    cases.close(cases.verify_agg("agg_wrong_signature", 3, sig_override=enc.g2_compress(sig_point)), Status.INVALID)
    cases.close(cases.verify_agg("agg_keys_swapped", 2, secrets=[b, a], messages=[m0, m1],
                                 signed=[(a, m0), (b, m1)]), Status.INVALID)
    cases.close(cases.verify_agg("agg_records_reordered", 2, secrets=[b, a], messages=[m1, m0],
                                 signed=[(a, m0), (b, m1)]), ok)
    cases.close(cases.verify_agg("agg_pair_left_out_of_signature", 3, secrets=[a, b, c], messages=[m0, m1, m2],
                                 signed=[(a, m0), (b, m1)]), Status.INVALID)

    # key and message corners
    cases.close(cases.verify_agg("agg_opposite_keys_same_message_infinity_signature", 2,
                                 secrets=[a, R_ORDER - a], messages=[m0, m0]), Status.INFINITY)
    cases.close(cases.verify_agg("agg_opposite_keys_same_message", 2, secrets=[a, R_ORDER - a], messages=[m0, m0],
                                 sig_override=enc.g2_compress(sig_point)), Status.INVALID)
    cases.close(cases.verify_agg("agg_keys_sum_to_infinity", 2, secrets=[a, R_ORDER - a], messages=[m0, m1]), ok)
    cases.close(cases.verify_agg("agg_same_pair_twice", 2, secrets=[a, a], messages=[m0, m0]), ok)
    cases.close(cases.verify_agg("agg_one_key_127_times", 127, secrets=[b] * 127), ok)
    cases.close(cases.verify_agg("agg_msg_len_0", 3, msg_len=0), ok)
    cases.close(cases.verify_agg("agg_msg_len_4096", 2, msg_len=4096), ok)
    case = cases.verify_agg("agg_desc_msg_len_ignored", 2)
    case.desc.msg_len = 5000
    cases.close(case, ok)
    cases.close(cases.verify_agg("agg_affine_key_outside_subgroup", 3, kfmt=affine,
                                 key_override={0: enc.g1_uncompressed(cn.g1_outside_subgroup(rng))}),
                Status.INVALID)
    cases.close(cases.verify_agg("agg_affine_key_order_3", 3, kfmt=affine, key_override={1: order3}),
                Status.INVALID)

    # key rejections
    cases.close(cases.verify_agg("agg_key_compression_clear", 3,
                                 key_override={1: cn.with_flags(enc.g1_compress(key_point), 0, enc.FLAG_C)}),
                Status.BAD_FLAGS)
    cases.close(cases.verify_agg("agg_key_infinity_last_bit", 3, key_override={2: cn.INFINITY_G1[:47] + b"\x01"}),
                Status.BAD_FLAGS)
    cases.close(cases.verify_agg("agg_key_x_equal_p", 3, key_override={0: cn.raw_x_encoding([P], enc.FLAG_C)}),
                Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_agg("agg_key_not_on_curve", 3,
                                 key_override={1: cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)}),
                Status.NOT_ON_CURVE)
    cases.close(cases.verify_agg("agg_key_order_3", 3, key_override={2: enc.g1_compress(cn.G1_ORDER3)}),
                Status.NOT_IN_SUBGROUP)
    cases.close(cases.verify_agg("agg_affine_key_off_curve", 3, kfmt=affine,
                                 key_override={0: _affine_raw(key_point[0], (key_point[1] + 1) % P)}),
                Status.NOT_ON_CURVE)
    cases.close(cases.verify_agg("agg_affine_key_y_equal_p", 3, kfmt=affine,
                                 key_override={2: _affine_raw(key_point[0], P)}), Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_agg("agg_affine_key_c_set", 3, kfmt=affine,
                                 key_override={1: cn.with_flags(enc.g1_uncompressed(key_point), enc.FLAG_C)}),
                Status.BAD_FLAGS)
    cases.close(cases.verify_agg("agg_affine_key_infinity", 3, kfmt=affine,
                                 key_override={1: enc.g1_uncompressed(None)}), Status.INFINITY)

    # signature rejections
    cases.close(cases.verify_agg("agg_signature_compression_clear", 2,
                                 sig_override=cn.with_flags(enc.g2_compress(sig_point), 0, enc.FLAG_C)),
                Status.BAD_FLAGS)
    cases.close(cases.verify_agg("agg_signature_x_c0_equal_p", 2, sig_override=cn.raw_x_encoding([7, P], enc.FLAG_C)),
                Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_agg("agg_signature_x_c1_equal_p", 2, sig_override=cn.raw_x_encoding([P, 7], enc.FLAG_C)),
                Status.X_OUT_OF_RANGE)
    cases.close(cases.verify_agg("agg_signature_not_on_curve", 2,
                                 sig_override=cn.raw_x_encoding([g2_x[1], g2_x[0]], enc.FLAG_C)), Status.NOT_ON_CURVE)
    cases.close(cases.verify_agg("agg_signature_outside_subgroup", 2,
                                 sig_override=enc.g2_compress(cn.g2_outside_subgroup(rng))), Status.NOT_IN_SUBGROUP)

    # descriptor and bus
    for name, slot in (("agg_dst_uncommitted", DST_UNCOMMITTED), ("agg_dst_slot_9", 9)):
        case = cases.verify_agg(name, 1)
        case.desc.dst_slot = slot
        cases.close(case, Status.BAD_DST)
    for name, field, value in (("agg_count_0", "count", 0), ("agg_kfmt_2", "kfmt", 2), ("agg_kfmt_255", "kfmt", 255)):
        case = cases.verify_agg(name, 1)
        setattr(case.desc, field, value)
        cases.close(case, Status.INVALID)
    case = cases.verify_agg("agg_record_read_error", 4)
    case.memory.read_errors.append((case.desc.key_addr + 3 * txn.PAIR_RECORD_BYTES, 16))
    cases.close(case, Status.BUS_ERROR)
    case = cases.verify_agg("agg_key_read_error", 4)
    case.memory.read_errors.append((unpack_record(case, 2)[0] + 32, 16))
    cases.close(case, Status.BUS_ERROR)
    case = cases.verify_agg("agg_message_read_error", 4)
    case.memory.read_errors.append((unpack_record(case, 3)[1], 16))
    cases.close(case, Status.BUS_ERROR)
    case = cases.verify_agg("agg_signature_read_error", 4)
    case.memory.read_errors.append((case.desc.sig_addr, 16))
    cases.close(case, Status.BUS_ERROR)


def unpack_record(case, index):
    """(key address, message address, length) of one record of a VERIFY_AGG case."""
    addr = case.desc.key_addr + index * txn.PAIR_RECORD_BYTES
    return txn.unpack_pair_record(case.memory.read(addr, txn.PAIR_RECORD_BYTES))


def unpack_batch_record(case, index):
    """(key address, message address, length, signature address) of one VERIFY_BATCH record."""
    addr = case.desc.key_addr + index * txn.PAIR_RECORD_BYTES
    return txn.unpack_batch_record(case.memory.read(addr, txn.PAIR_RECORD_BYTES))


def unlocked_cases(cases):
    cases.close(*cases.hash_job("hash_unlocked", expected=Status.NO_CONSTANTS))
    cases.close(cases.verify_fast("fast_unlocked", [cases.secret()]), Status.NO_CONSTANTS)
    cases.close(cases.verify_agg("agg_unlocked", 1), Status.NO_CONSTANTS)
    case = cases.new("check_g1_unlocked", txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    cases.close(case, Status.OK)
    case = cases.new("check_g2_unlocked", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(SIG_OFFSET, cases.valid_signature())
    cases.close(case, Status.OK)


def no_pairing_cases(cases):
    cases.close(*cases.hash_job("hash"))
    cases.close(cases.verify_fast("fast", [cases.secret()]), Status.INVALID)
    cases.close(cases.verify_agg("agg", 1), Status.INVALID)
    cases.close(cases.verify_agg("agg_affine", 1, kfmt=txn.KFMT_AFFINE_TRUSTED), Status.INVALID)
    case = cases.new("check_g1", txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    cases.close(case, Status.OK)
    case = cases.new("check_g2_infinity", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(SIG_OFFSET, cn.INFINITY_G2)
    cases.close(case, Status.INFINITY)


def no_g1_cases(cases):
    affine = txn.KFMT_AFFINE_TRUSTED
    cases.close(*cases.hash_job("hash"))
    case = cases.new("check_g2", txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(SIG_OFFSET, cases.valid_signature())
    cases.close(case, Status.OK)
    case = cases.new("check_g1", txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(KEY_OFFSET, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    cases.close(case, Status.INVALID)
    cases.close(cases.verify_fast("fast", [cases.secret()]), Status.INVALID)
    cases.close(cases.verify_fast("fast_affine", [cases.secret()], kfmt=affine), Status.INVALID)
    cases.close(cases.verify_agg("agg", 2), Status.INVALID)
    cases.close(cases.verify_agg("agg_affine", 4, kfmt=affine), Status.OK)
    cases.close(cases.verify_agg("agg_affine_wrong_signature", 2, kfmt=affine,
                                 sig_override=cases.valid_signature()), Status.INVALID)
    key = enc.g1_uncompressed(G1.mul(G1_GEN, cases.secret()))
    cases.close(cases.verify_agg("agg_affine_key_off_curve", 2, kfmt=affine,
                                 key_override={1: key[:95] + bytes([key[95] ^ 1])}), Status.NOT_ON_CURVE)
    cases.close(cases.verify_agg("agg_affine_infinity_signature", 2, kfmt=affine, sig_override=cn.INFINITY_G2),
                Status.INFINITY)
    case = cases.verify_agg("agg_dst_uncommitted", 1)
    case.desc.dst_slot = DST_UNCOMMITTED
    cases.close(case, Status.INVALID)
    case = cases.verify_agg("agg_affine_dst_uncommitted", 1, kfmt=affine)
    case.desc.dst_slot = DST_UNCOMMITTED
    cases.close(case, Status.BAD_DST)


def hash_batch_cases(cases, count):
    for k in range(count):
        cases.close(*cases.hash_job(f"hash_batch_{k}"))


def hash_g1_job(cases, name, msg_len=32, expected=Status.OK, msg_shift=0, dst_slot=DST_MAIN, **fields):
    """A HASH_G1 job laid out as a HASH_G2 job of the same arguments."""
    case, expected = cases.hash_job(name, msg_len=msg_len, expected=expected, msg_shift=msg_shift,
                                    dst_slot=dst_slot, **fields)
    case.desc.opcode = txn.OPC_HASH_G1
    return case, expected


def hash_g1_batch_cases(cases, count):
    for k in range(count):
        cases.close(*hash_g1_job(cases, f"hash_g1_batch_{k}"))

# WRITERS


def _chunks(addr, data):
    """Pieces of data that each lie within one 16-byte beat."""
    offset = 0
    while offset < len(data):
        take = min(len(data) - offset, txn.BEAT_BYTES - (addr + offset) % txn.BEAT_BYTES)
        yield addr + offset, data[offset:offset + take]
        offset += take


def _le_hex(data):
    return f"{int.from_bytes(data, 'little'):0{2 * len(data)}x}"


def write_case_file(path, cases, command):
    with open(path, "w") as out:
        out.write(f"// generated by {command} in dv/model\n")
        out.write(f"build {cases.build}\n")
        out.write(f"consts_locked {int(cases.consts_locked)}\n")
        for slot, dst in sorted(DST_TABLE.items()):
            out.write(f"dst_len {slot} {len(dst)}\n")
            for addr, piece in _chunks(0, dst):
                out.write(f"dst_data {slot} {addr} {len(piece)} {_le_hex(piece)}\n")
        for case in cases.cases:
            out.write(f"case {case.index} {case.name}\n")
            for addr, data in case.memory.regions():
                for piece_addr, piece in _chunks(addr, data):
                    out.write(f"mem {piece_addr:016x} {len(piece)} {_le_hex(piece)}\n")
            for start, size in case.memory.read_errors:
                out.write(f"read_error {start:016x} {size}\n")
            for start, size in case.memory.write_errors:
                out.write(f"write_error {start:016x} {size}\n")
            out.write(f"desc {_le_hex(case.desc.pack())}\n")
            outcome = case.outcome
            out.write(f"expect {case.desc.tag:02x} {outcome.status} {outcome.status_name}\n")
            for addr, data in outcome.writes:
                for piece_addr, piece in _chunks(addr, data):
                    out.write(f"result {piece_addr:016x} {len(piece)} {_le_hex(piece)}\n")
            out.write("end\n")


def _fp2_hex(value):
    return f"{value[0]:096x} {value[1]:096x}"


def _point_line(label, point):
    if point is None:
        return f"{label} inf\n"
    return f"{label} {_fp2_hex(point[0])} {_fp2_hex(point[1])}\n"


def map_vectors(seed, table):
    """(name, load-buffer words) for the map unit test."""
    rng = random.Random(seed)
    rand_u = lambda: (rng.randrange(P), rng.randrange(P))
    zero = fd.F2_ZERO
    rows = []
    for u in h2c.exceptional_u_values(table):
        rows.append(("exceptional_both", h2c.words_for_u(u) + h2c.words_for_u(u)))
        rows.append(("exceptional_first", h2c.words_for_u(u) + h2c.words_for_u(rand_u())))
        rows.append(("exceptional_second", h2c.words_for_u(rand_u()) + h2c.words_for_u(u)))
    u = rand_u()
    rows.append(("equal_inputs", h2c.words_for_u(u) * 2))
    rows.append(("opposite_inputs_sum_infinity", h2c.words_for_u(u) + h2c.words_for_u(fd.f2_neg(u))))
    rows.append(("u_c0_zero", h2c.words_for_u((0, rng.randrange(P))) + h2c.words_for_u((0, 1))))
    rows.append(("u_p_minus_1", h2c.words_for_u((P - 1, P - 1)) + h2c.words_for_u((1, 0))))
    rows.append(("words_all_ones", [(1 << 256) - 1] * 8))
    rows.append(("words_equal_p", [P >> 256, P & ((1 << 256) - 1)] * 4))
    mismatches = h2c.sgn0_mismatch_u_values(16, seed, table)
    for k in range(0, len(mismatches), 2):
        rows.append((f"sgn0_montgomery_differs_{k // 2}",
                     h2c.words_for_u(mismatches[k][0]) + h2c.words_for_u(mismatches[k + 1][0])))
    for k in range(16):
        rows.append((f"random_{k}", [rng.randrange(1 << 256) for _ in range(8)]))
    # One SWU candidate is the kernel x. Its g is a non-square, so the map takes the other.
    for k, (u, candidate) in enumerate(h2c.kernel_candidate_u_values(table)):
        rows.append((f"kernel_{candidate}_candidate_{k}", h2c.words_for_u(u) + h2c.words_for_u(rand_u())))
    return rows


def write_map_vectors(path, seed, table, command):
    with open(path, "w") as out:
        out.write(f"// generated by {command} in dv/model\n")
        for index, (name, words) in enumerate(map_vectors(seed, table)):
            u0, u1 = h2c.field_elements_from_words(words)
            out.write(f"vector {index} {name}\n")
            for slot, word in enumerate(words):
                out.write(f"lb {slot} {word:064x}\n")
            out.write(f"u0 {_fp2_hex(u0)}\n")
            out.write(f"u1 {_fp2_hex(u1)}\n")
            swu = [h2c.map_to_curve_sswu(u, table) for u in (u0, u1)]
            iso = [table.iso_map(point) for point in swu]
            for k in range(2):
                out.write(_point_line(f"swu{k}", swu[k]))
            for k in range(2):
                out.write(_point_line(f"iso{k}", iso[k]))
            total = E2.add(*iso)
            out.write(_point_line("sum", total))
            out.write(_point_line("clear", g2_clear_cofactor(total)))
            out.write("end\n")

def pairing_vectors(seed):
    """(name, pairs, traced) for the pair unit. Traced vectors carry f and T after every bit."""
    rng = random.Random(seed)
    scalar = lambda: rng.randrange(1, R_ORDER)
    g1 = lambda k: G1.mul(G1_GEN, k)
    g2 = lambda k: E2.mul(G2_GEN, k)
    rows = [
        ("generator_pair", [(G1_GEN, G2_GEN)], True),
        ("random_2_pairs", [(g1(scalar()), g2(scalar())), (g1(scalar()), g2(scalar()))], True),
    ]
    a, b = scalar(), scalar()
    rows.append(("bilinear_product_one", [(g1(a), g2(b)), (G1.neg(g1(b)), g2(a))], False))
    hashed = g2(scalar())
    keys = [scalar() for _ in range(3)]
    signature = E2.mul(hashed, sum(keys) % R_ORDER)
    rows.append(("verify_fast_shape_one", [(pr.NEG_G1, signature), (g1(sum(keys) % R_ORDER), hashed)], False))
    rows.append(("verify_fast_shape_wrong_signature",
                 [(pr.NEG_G1, E2.add(signature, G2_GEN)), (g1(sum(keys) % R_ORDER), hashed)], False))
    rows.append(("same_pair_twice", [(g1(a), g2(b))] * 2, False))
    # With the signature pair, 9 data pairs fill both private slots and one pool page, and a
    # tenth takes the first slot of a second page.
    for count, name in ((9, "one_pool_page_product_one"), (10, "two_pool_pages_product_one"),
                        (127, "full_product_one")):
        secrets = [scalar() for _ in range(count)]
        points = [g2(scalar()) for _ in range(count)]
        total = None
        for secret, point in zip(secrets, points):
            total = E2.add(total, E2.mul(point, secret))
        rows.append((name, [(pr.NEG_G1, total)] + [(g1(s), q) for s, q in zip(secrets, points)], False))
    rows.append(("full_product_not_one", rows[-1][1][:-1] + [(g1(scalar()), rows[-1][1][-1][1])], False))
    return rows


def _f12_line(label, f):
    return f"{label} " + " ".join(_fp2_hex(c) for c in f) + "\n"


def write_pairing_vectors(path, seed, command):
    with open(path, "w") as out:
        out.write(f"// generated by {command} in dv/model\n")
        for index, (name, pairs, traced) in enumerate(pairing_vectors(seed)):
            out.write(f"vector {index} {name}\n")
            out.write(f"pairs {len(pairs)}\n")
            for k, (p_point, q_point) in enumerate(pairs):
                out.write(f"pair {k} {p_point[0]:096x} {p_point[1]:096x} {_fp2_hex(q_point[0])} {_fp2_hex(q_point[1])}\n")
            trace = [] if traced else None
            f = pr.miller_loop(pairs, trace)
            for position, bit, f_bit, points in trace or []:
                out.write(_f12_line(f"bit {position} {bit}", f_bit))
                for k, (x, y, z) in enumerate(points):
                    out.write(f"t {position} {k} {_fp2_hex(x)} {_fp2_hex(y)} {_fp2_hex(z)}\n")
            easy = pr.final_exponentiation_easy(f)
            final = pr.final_exponentiation_hard(easy)
            out.write(_f12_line("miller", f))
            out.write(_f12_line("easy", easy))
            out.write(_f12_line("final", final))
            out.write(f"one {int(fd.f12_is_one(final))}\n")
            out.write("end\n")


def xmd_vectors(seed):
    """(name, msg, dst) around the SHA-256 padding boundaries of msg_prime and of each b_i."""
    rng = random.Random(seed)
    data = lambda length: bytes(rng.randrange(256) for _ in range(length))
    rows = []
    # msg_prime is msg_len + dst_len + 68 bytes, so a 43-byte DST puts the 55/56 boundary at 8/9.
    for msg_len in (0, 1, 8, 9, 16, 17, 32, 72, 73, 4096):
        rows.append((f"msg_{msg_len}_dst_43", data(msg_len), data(43)))
    # Each later block hashes dst_len + 34 bytes.
    for dst_len in (1, 21, 22, 29, 30, 64, 255):
        rows.append((f"msg_32_dst_{dst_len}", data(32), data(dst_len)))
    rows.append(("msg_4096_dst_255", data(4096), data(255)))
    return rows


def write_xmd_vectors(path, seed, command):
    with open(path, "w") as out:
        out.write(f"// generated by {command} in dv/model\n")
        for index, (name, msg, dst) in enumerate(xmd_vectors(seed)):
            out.write(f"vector {index} {name}\n")
            out.write(f"dst {len(dst)}\n")
            for addr, piece in _chunks(0, dst):
                out.write(f"dst_data {addr} {len(piece)} {_le_hex(piece)}\n")
            out.write(f"msg {len(msg)}\n")
            for addr, piece in _chunks(0, msg):
                out.write(f"msg_data {addr} {len(piece)} {_le_hex(piece)}\n")
            words = h2c.load_buffer_words(h2c.expand_message_xmd(msg, dst, h2c.UNIFORM_BYTES))
            for slot, word in enumerate(words):
                out.write(f"lb {slot} {word:064x}\n")
            out.write(f"blocks {h2c.xmd_block_count(len(msg), len(dst))}\n")
            out.write("end\n")

# CLI


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.cases")
    parser.add_argument("--out", required=True, help="directory for the case files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hash-jobs", type=int, default=256)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    command = f"python3 -m hbv_model.cases --out {args.out} --seed {args.seed}"
    if args.hash_jobs != 256:
        command += f" --hash-jobs {args.hash_jobs}"

    lists = [
        ("directed.cases", CaseList(args.seed), directed_cases),
        ("unlocked.cases", CaseList(args.seed + 1, consts_locked=False), unlocked_cases),
        ("no_pairing.cases", CaseList(args.seed + 2, build="no_pairing"), no_pairing_cases),
        ("no_g1.cases", CaseList(args.seed + 4, build="no_g1"), no_g1_cases),
        ("hash_batch.cases", CaseList(args.seed + 3), lambda c: hash_batch_cases(c, args.hash_jobs)),
    ]
    for name, cases, fill in lists:
        fill(cases)
        write_case_file(out / name, cases, command)
        print(f"{name}: {len(cases.cases)} cases")
    write_map_vectors(out / "map.vectors", args.seed, cs.derive(), command)
    write_xmd_vectors(out / "xmd.vectors", args.seed, command)
    write_pairing_vectors(out / "pairing.vectors", args.seed, command)
    cs.write_table_file(out / "loaded_consts.hex", cs.derive())
    return 0


if __name__ == "__main__":
    sys.exit(main())
