import hashlib
import pathlib
import subprocess
import sys
import tempfile

from check_txn import _package, _struct_fields
from hbv_model import cases as cg
from hbv_model import corners as cn
from hbv_model import drbg as hd
from hbv_model import encoding as enc
from hbv_model import txn
from hbv_model.curve import E2, G1, G1_GEN, G2_GEN
from hbv_model.encoding import Status
from hbv_model.field import R_ORDER
from hbv_model.hash_to_curve import hash_to_g2

ROOT = pathlib.Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
SELFTEST_BLOCK = 0x48F1BD755B6B0625155A440483340D86901795FB5F804E0E5E2720D8C1692912

# HASH_DRBG FROM THE STANDARD
# Hash_df, Instantiate, Reseed and Generate of NIST SP 800-90A Rev. 1 (10.1.1 and 10.3.1),
# written again over hashlib with plain integers, to hold the model's DRBG against.


def plain_hash_df(data, bits):
    blocks = -(-bits // 256)
    temp = b"".join(hashlib.sha256(bytes([i]) + bits.to_bytes(4, "big") + data).digest()
                    for i in range(1, blocks + 1))
    return int.from_bytes(temp, "big") >> (256 * blocks - bits)


class PlainDrbg:
    def __init__(self, entropy, nonce):
        self.seed(plain_hash_df(entropy + nonce, 440))

    def seed(self, value):
        self.v = value
        self.c = plain_hash_df(b"\x00" + value.to_bytes(55, "big"), 440)
        self.reseed_counter = 1

    def reseed(self, entropy):
        self.seed(plain_hash_df(b"\x01" + self.v.to_bytes(55, "big") + entropy, 440))

    def generate(self, bits):
        data = self.v
        output = b""
        while len(output) * 8 < bits:
            output += hashlib.sha256(data.to_bytes(55, "big")).digest()
            data = (data + 1) % 2**440
        h = int.from_bytes(hashlib.sha256(b"\x03" + self.v.to_bytes(55, "big")).digest(), "big")
        self.v = (self.v + h + self.c + self.reseed_counter) % 2**440
        self.reseed_counter += 1
        return output[: bits // 8]


def _seed(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def test_drbg_against_plain_computation(rng):
    for _ in range(4):
        entropy, nonce = _seed(rng, 32), _seed(rng, 16)
        model = hd.HashDrbg()
        plain = PlainDrbg(entropy, nonce)
        model.instantiate(entropy, nonce)
        assert model.v == plain.v and model.c == plain.c
        for call in range(12):
            if call in (5, 9):
                entropy = _seed(rng, 32)
                model.reseed(entropy)
                plain.reseed(entropy)
            block = model.generate_block()
            assert block == plain.generate(256), call
            assert model.counter == plain.reseed_counter


def test_drbg_hash_df_lengths(rng):
    data = _seed(rng, 70)
    for bits in (8, 255, 256, 257, 440, 512):
        value = int.from_bytes(hd.hash_df(data, bits), "big") >> (-bits % 8)
        assert value == plain_hash_df(data, bits), bits


def test_drbg_selftest_constant(rng):
    assert int.from_bytes(hd.selftest_block(), "big") == SELFTEST_BLOCK
    plain = PlainDrbg(bytes(range(0x20)), bytes(range(0x20, 0x30)))
    assert int.from_bytes(plain.generate(256), "big") == SELFTEST_BLOCK


def test_drbg_scalar_and_interval(rng):
    drbg = hd.HashDrbg(interval=3)
    drbg.instantiate(_seed(rng, 32), _seed(rng, 16))
    plain = PlainDrbg.__new__(PlainDrbg)
    plain.v, plain.c, plain.reseed_counter = drbg.v, drbg.c, drbg.counter
    for _ in range(3):
        scalar = drbg.generate_scalar()
        assert scalar == int.from_bytes(plain.generate(64), "big") | 1 << 63
    assert drbg.reseed_required
    try:
        drbg.generate_scalar()
    except hd.ReseedRequired:
        pass
    else:
        raise AssertionError("generate call past the interval")
    drbg.reseed(_seed(rng, 32))
    assert not drbg.reseed_required and drbg.counter == 1


def test_seed_words(rng):
    seed = bytes(range(1, 49))
    words = hd.seed_words(seed)
    assert len(words) == 12 and words[0] == 0x04030201 and words[8] == 0x24232221

# VERIFY_BATCH


def _batch_memory(rng, count, kfmt=txn.KFMT_AFFINE_TRUSTED, bad=None):
    """A batch of count records, record bad signed over another message."""
    dst = {1: b"BATCH-DST"}
    memory = txn.HostMemory()
    records = b""
    signatures = []
    for k in range(count):
        secret = rng.randrange(1, R_ORDER)
        msg = bytes([k]) * 20
        key = G1.mul(G1_GEN, secret)
        key_data = enc.g1_uncompressed(key) if kfmt == txn.KFMT_AFFINE_TRUSTED else enc.g1_compress(key)
        signature = E2.mul(hash_to_g2(msg + (b"!" if k == bad else b""), dst[1]), secret)
        signatures.append(signature)
        memory.write(0x10000 + 0x100 * k, key_data)
        memory.write(0x20000 + 0x100 * k, msg)
        memory.write(0x30000 + 0x100 * k, enc.g2_compress(signature))
        records += txn.pack_batch_record(0x10000 + 0x100 * k, 0x20000 + 0x100 * k, len(msg), 0x30000 + 0x100 * k)
    memory.write(0x1000, records)
    desc = txn.Descriptor(opcode=txn.OPC_VERIFY_BATCH, kfmt=kfmt, dst_slot=1, count=count, key_addr=0x1000)
    return desc, memory, dst, signatures


def _drbg(rng):
    drbg = hd.HashDrbg()
    drbg.instantiate(_seed(rng, 32), _seed(rng, 16))
    return drbg


def test_batch_record_layout_matches_package(rng):
    record = int.from_bytes(txn.pack_batch_record(0xA1A2A3A4A5A6A7A8, 0xB1B2B3B4B5B6B7B8, 0x0FED,
                                                  0xC1C2C3C4C5C6C7C8), "little")
    expected = {"key_addr": 0xA1A2A3A4A5A6A7A8, "msg_addr": 0xB1B2B3B4B5B6B7B8, "msg_len": 0x0FED,
                "reserved": 0, "sig_addr": 0xC1C2C3C4C5C6C7C8}
    for field, low, width in _struct_fields(_package(), "hbv_batch_rec_t"):
        assert (record >> low) & ((1 << width) - 1) == expected[field], field


def test_batch_valid_and_bad(rng):
    for kfmt in (txn.KFMT_AFFINE_TRUSTED, txn.KFMT_COMPRESSED):
        desc, memory, dst, _ = _batch_memory(rng, 3, kfmt)
        drbg = _drbg(rng)
        outcome = txn.run_job(desc, memory, dst, scalars=drbg)
        assert outcome.status == Status.OK and outcome.scalars_drawn == 3, outcome
        assert drbg.counter == 4
    for bad in (0, 2):
        desc, memory, dst, _ = _batch_memory(rng, 3, bad=bad)
        assert txn.run_job(desc, memory, dst, scalars=_drbg(rng)).status == Status.INVALID


def test_batch_scalars_from_list_match_drbg(rng):
    desc, memory, dst, _ = _batch_memory(rng, 2)
    drbg = _drbg(rng)
    copy = hd.HashDrbg()
    copy.v, copy.c, copy.counter, copy.instantiated = drbg.v, drbg.c, drbg.counter, True
    scalars = [copy.generate_scalar() for _ in range(2)]
    assert all(scalar >> 63 == 1 for scalar in scalars)
    assert txn.run_job(desc, memory, dst, scalars=scalars).status == Status.OK
    assert txn.run_job(desc, memory, dst, scalars=drbg).status == Status.OK
    assert (drbg.v, drbg.c) == (copy.v, copy.c)
    assert txn.run_job(desc, memory, dst, scalars=scalars[:1]).status == Status.NO_SEED


def test_batch_cancelling_pair(rng):
    """Signatures moved by D and -D still sum to the aggregate, which VERIFY_AGG accepts and the
    scalars of VERIFY_BATCH refuse."""
    desc, memory, dst, signatures = _batch_memory(rng, 2)
    shift = E2.mul(G2_GEN, rng.randrange(1, R_ORDER))
    for k, sign in ((0, 1), (1, -1)):
        moved = E2.add(signatures[k], shift if sign > 0 else E2.neg(shift))
        memory.write(0x30000 + 0x100 * k, enc.g2_compress(moved))
    assert txn.run_job(desc, memory, dst, scalars=_drbg(rng)).status == Status.INVALID
    assert txn.run_job(desc, memory, dst, scalars=[1 << 63, 1 << 63]).status == Status.OK
    total = E2.add(*signatures)
    memory.write(0x40000, enc.g2_compress(total))
    agg = txn.Descriptor(opcode=txn.OPC_VERIFY_AGG, kfmt=desc.kfmt, dst_slot=1, count=2, key_addr=0x1000,
                         sig_addr=0x40000)
    assert txn.run_job(agg, memory, dst).status == Status.OK


def test_batch_signature_sum_at_infinity(rng):
    desc, memory, dst, signatures = _batch_memory(rng, 2)
    memory.write(0x30100, enc.g2_compress(E2.neg(signatures[0])))
    outcome = txn.run_job(desc, memory, dst, scalars=[(1 << 63) | 5, (1 << 63) | 5])
    assert outcome.status == Status.INVALID and outcome.reason.startswith("signature sum"), outcome
    outcome = txn.run_job(desc, memory, dst, scalars=[(1 << 63) | 5, (1 << 63) | 6])
    assert outcome.status == Status.INVALID and not outcome.reason.startswith("signature sum"), outcome


def test_batch_order_3_key(rng):
    desc, memory, dst, _ = _batch_memory(rng, 2)
    memory.write(0x10100, enc.g1_uncompressed(cn.G1_ORDER3))
    three = (1 << 63) + 1  # divisible by 3
    assert three % 3 == 0
    outcome = txn.run_job(desc, memory, dst, scalars=[(1 << 63) | 1, three])
    assert outcome.status == Status.INFINITY and outcome.scalars_drawn == 2, outcome
    assert txn.run_job(desc, memory, dst, scalars=[three + 1, three + 1]).status == Status.INVALID
    outcome = txn.run_job(desc, memory, dst, scalars=[three, three + 1])
    assert outcome.status == Status.INVALID, outcome


def test_batch_check_order(rng):
    # a subgroup fault of record 0 loses to a parse fault of a later record
    desc, memory, dst, _ = _batch_memory(rng, 3, txn.KFMT_COMPRESSED)
    memory.write(0x10000, enc.g1_compress(cn.g1_outside_subgroup(rng)))
    memory.write(0x30200, cn.with_flags(cn.INFINITY_G2, enc.FLAG_S))
    assert txn.run_job(desc, memory, dst, scalars=_drbg(rng)).status == Status.BAD_FLAGS
    # signature checks come before the key checks of the same record
    memory.write(0x30200, enc.g2_compress(cn.g2_outside_subgroup(rng)))
    memory.write(0x10000, enc.g1_compress(G1.mul(G1_GEN, 5)))
    memory.write(0x10200, cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C))
    assert txn.run_job(desc, memory, dst, scalars=_drbg(rng)).status == Status.NOT_ON_CURVE
    memory.write(0x10200, enc.g1_compress(cn.G1_ORDER3))
    outcome = txn.run_job(desc, memory, dst, scalars=_drbg(rng))
    assert outcome.status == Status.NOT_IN_SUBGROUP and "signature" in outcome.reason, outcome
    assert outcome.scalars_drawn == 0
    # the message length of record 1 is found as the record is first read, before any scalar
    desc, memory, dst, _ = _batch_memory(rng, 2)
    memory.write(0x1000 + 32 + 16, (4097).to_bytes(2, "little"))
    outcome = txn.run_job(desc, memory, dst, scalars=_drbg(rng))
    assert outcome.status == Status.BAD_LENGTH and outcome.scalars_drawn == 0, outcome


def test_batch_admission(rng):
    desc, memory, dst, _ = _batch_memory(rng, 1)
    assert txn.run_job(desc, memory, dst, scalars=None).status == Status.NO_SEED
    assert txn.run_job(desc, memory, dst, scalars=hd.HashDrbg()).status == Status.NO_SEED
    assert txn.run_job(desc, memory, dst, consts_locked=False, scalars=None).status == Status.NO_CONSTANTS
    for build in ("no_pairing", "no_g1"):
        assert txn.run_job(desc, memory, {}, consts_locked=False, build=build).status == Status.INVALID
    for field, value in (("count", 0), ("count", 128), ("kfmt", 2)):
        bad = txn.Descriptor(**{**desc.__dict__, field: value})
        assert txn.run_job(bad, memory, {}, consts_locked=False).status == Status.INVALID
    for slot in (0, 9):
        bad = txn.Descriptor(**{**desc.__dict__, "dst_slot": slot})
        assert txn.run_job(bad, memory, dst, consts_locked=False).status == Status.BAD_DST
    outcome = txn.run_job(desc, memory, dst, scalars=None)
    assert outcome.scalars_drawn == 0


def _batch_case_files():
    # top_batch_g1.cases holds HASH_G1 jobs of the release 1.1 tests, and the mixed-traffic files
    # come from a generator of their own
    return sorted(path.name for path in CASES.glob("top_batch_*.cases")
                  if path.name != "top_batch_g1.cases" and "gen_cases.py" in path.read_text().split("\n", 1)[0])


def test_batch_case_files(rng):
    # The committed batch case files are regenerated with the command in their first line.
    names = _batch_case_files()
    assert names, "no batch case files"
    header = (CASES / names[0]).read_text().splitlines()[0]
    seed = header.split("--seed ")[1].split()[0]
    with tempfile.TemporaryDirectory() as folder:
        subprocess.run([sys.executable, str(ROOT / "dv" / "tb" / "gen_cases.py"), "--out", folder, "--seed", seed,
                        "--only", *names], check=True, capture_output=True)
        for name in names:
            fresh = (pathlib.Path(folder) / name).read_text().replace(folder, "dv/tests/cases")
            assert fresh == (CASES / name).read_text(), f"{name} is not current"


def test_batch_case_expectations(rng):
    statuses = {}
    for name in _batch_case_files():
        current = None
        for line in (CASES / name).read_text().splitlines():
            if line.startswith("case "):
                current = line.split()[2]
            elif line.startswith("expect "):
                statuses[(name, current)] = line.split()[3]
    named = {
        ("top_batch_verify.cases", "ok_16_affine"): "OK",
        ("top_batch_verify.cases", "cancelling_pair"): "INVALID",
        ("top_batch_verify.cases", "cancelling_pair_agg"): "OK",
        ("top_batch_seed.cases", "order_3_key_divides"): "INFINITY",
        ("top_batch_seed.cases", "order_3_key"): "INVALID",
        ("top_batch_seed.cases", "unseeded"): "NO_SEED",
        ("top_batch_no_pairing.cases", "batch"): "INVALID",
        ("top_batch_no_g1.cases", "batch"): "INVALID",
    }
    for key, status in named.items():
        assert statuses.get(key) == status, (key, statuses.get(key))
