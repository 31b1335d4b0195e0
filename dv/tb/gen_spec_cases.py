import argparse
import copy
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from hbv_model import cases as cs  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import hash_to_curve as h2c  # noqa: E402
from hbv_model import txn  # noqa: E402
from hbv_model.curve import E2, G1, G1_GEN  # noqa: E402
from hbv_model.encoding import Status  # noqa: E402
from hbv_model.field import R_ORDER  # noqa: E402

FILLER_OPCODE = 0x00
BUSY_JOBS = 18
FILLERS = 16


class ReservedFilled(txn.Descriptor):
    """Descriptor whose reserved bytes 40 to 63 are all set."""

    def pack(self):
        data = bytearray(super().pack())
        data[40:64] = bytes([0xA5]) * 24
        return bytes(data)


def fill_unused(case, fields):
    case.desc.__class__ = ReservedFilled
    for name, value in fields.items():
        setattr(case.desc, name, value)


def check_g2(cases, name, offset=cs.SIG_OFFSET):
    case = cases.new(name, txn.OPC_CHECK_G2)
    case.desc.sig_addr = case.put(offset, cases.valid_signature())
    return case


def check_g1(cases, name, offset=cs.KEY_OFFSET):
    case = cases.new(name, txn.OPC_CHECK_G1)
    case.desc.key_addr = case.put(offset, enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    return case


def bad_flags_g2(cases, name):
    case = check_g2(cases, name)
    signature = bytearray(cases.valid_signature())
    signature[0] &= ~enc.FLAG_C & 0xFF
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, bytes(signature))
    return case


def spec_cases(cases):
    # fields that the opcode does not use, and reserved bytes
    case = check_g2(cases, "g2_unused_fields")
    fill_unused(case, dict(kfmt=0xFF, count=0xFFFF, msg_len=0xFFFF, dst_slot=9, msg_addr=(1 << 64) - 16,
                           key_addr=0x1234_5678_9ABC_DEF0, out_addr=(1 << 64) - 1))
    cases.close(case, Status.OK)
    case = check_g1(cases, "g1_unused_fields")
    fill_unused(case, dict(kfmt=0x80, count=0x8000, msg_len=0x1001, dst_slot=0xFF, msg_addr=(1 << 64) - 16,
                           sig_addr=0xFEDC_BA98_7654_3210, out_addr=(1 << 64) - 1))
    cases.close(case, Status.OK)
    case, _ = cases.hash_job("hash_unused_fields")
    fill_unused(case, dict(kfmt=0xFF, count=0xFFFF, key_addr=(1 << 64) - 16, sig_addr=(1 << 64) - 16))
    cases.close(case, Status.OK)
    bad_key = bytearray(enc.g1_compress(G1.mul(G1_GEN, cases.secret())))
    bad_key[0] &= ~enc.FLAG_C & 0xFF
    case = cases.verify_agg("agg_msg_len_unused", 1, key_override={0: bytes(bad_key)})
    case.desc.msg_len = 0xFFFF
    cases.close(case, Status.BAD_FLAGS)

    # admission checks in the order of the table
    for name, fields, status in (
            ("fast_count_0_len_4097", dict(count=0, msg_len=4097), Status.INVALID),
            ("fast_len_4097_bad_dst", dict(msg_len=4097, dst_slot=cs.DST_UNCOMMITTED), Status.BAD_LENGTH),
            ("fast_dst_9", dict(dst_slot=9), Status.BAD_DST)):
        case = cases.verify_fast(name, [cases.secret()])
        for field, value in fields.items():
            setattr(case.desc, field, value)
        cases.close(case, status)
    for name, fields, status in (
            ("agg_count_128_bad_dst", dict(count=128, dst_slot=9), Status.INVALID),
            ("agg_kfmt_2_bad_dst", dict(kfmt=2, dst_slot=cs.DST_UNCOMMITTED), Status.INVALID),
            ("agg_dst_uncommitted", dict(dst_slot=cs.DST_UNCOMMITTED), Status.BAD_DST)):
        case = cases.verify_agg(name, 1)
        for field, value in fields.items():
            setattr(case.desc, field, value)
        cases.close(case, status)

    # read errors on one beat of an input; the testbench answers the first with DECERR
    case = check_g2(cases, "g2_read_error_first")
    case.memory.read_errors.append((case.desc.sig_addr, 16))
    cases.close(case, Status.BUS_ERROR)
    case = check_g2(cases, "g2_read_error_middle")
    case.memory.read_errors.append((case.desc.sig_addr + 32, 16))
    cases.close(case, Status.BUS_ERROR)
    case = check_g1(cases, "g1_read_error_last")
    case.memory.read_errors.append((case.desc.key_addr + 32, 16))
    cases.close(case, Status.BUS_ERROR)

    # inputs and a result at addresses off the beat grid, across a 4 KiB boundary
    cases.close(check_g2(cases, "g2_unaligned_4k", cs.SIG_OFFSET + 0x1000 - 0x29), Status.OK)
    cases.close(check_g1(cases, "g1_unaligned_4k", cs.KEY_OFFSET + 0x1000 - 0x17), Status.OK)
    case, _ = cases.hash_job("hash_unaligned_4k", msg_len=40, msg_shift=0x1000 - 0x11)
    case.desc.out_addr = case.base + 0x3000 - 0x65
    cases.close(case, Status.OK)

    # aborts against bus errors
    case, _ = cases.hash_job("hash_abort_before_error", msg_len=4096)
    case.memory.read_errors.append((case.desc.msg_addr + 4096 - 16, 16))
    cases.close(case, Status.BUS_ERROR)
    case, _ = cases.hash_job("hash_write_error_abort")
    case.memory.write_errors.append((case.desc.out_addr, txn.RESULT_BYTES))
    cases.close(case, Status.BUS_ERROR)

    # jobs that fail after admission and hold their contexts while the completion ring is full,
    # then one descriptor in admission and one behind it
    for name in [f"busy_g2_{k}" for k in range(BUSY_JOBS)] + ["held_admission", "held_fetcher"]:
        cases.close(bad_flags_g2(cases, name), Status.BAD_FLAGS)

    for k in range(FILLERS):
        cases.close(cases.new(f"filler_{k}", FILLER_OPCODE), Status.INVALID)

    # two long jobs whose ring indices come round while they run, and the jobs posted there next,
    # one under a tag of its own and one under the tag of the long job it replaces
    long_jobs = [cases.verify_fast(f"reuse_long_{k}", [cases.secret()]) for k in range(2)]
    for case in long_jobs:
        cases.close(case, Status.OK)
    for name, tag in (("reuse_own_tag", None), ("reuse_same_tag", long_jobs[1].desc.tag)):
        case = bad_flags_g2(cases, name)
        if tag is not None:
            case.desc.tag = tag
        cases.close(case, Status.BAD_FLAGS)


def ring_reuse_cases(cases):
    for k in range(FILLERS):
        cases.close(cases.new(f"filler_{k}", FILLER_OPCODE), Status.INVALID)

    # jobs posted at ring indices 0 to 2, which run to their end
    fast = cases.verify_fast("ring_old_fast", [cases.secret()])
    agg = cases.verify_agg("ring_old_agg", 1)
    for case in (fast, agg):
        case.desc.out_addr = case.base + cs.OUT_OFFSET
    cases.close(fast, Status.OK)
    cases.close(agg, Status.OK)
    cases.close(*cases.hash_job("ring_old_hash", msg_len=64))

    # descriptors written at the same indices while those run, early and near their end
    early = ring_round(cases, "ring_new", (fast, agg), fast_verifies=True, out_shift=0x40,
                       fast_kfmt=txn.KFMT_AFFINE_TRUSTED, fast_msg_len=96, hash_msg_len=20)
    ring_round(cases, "ring_late", early, fast_verifies=False, out_shift=0x80,
               fast_kfmt=txn.KFMT_COMPRESSED, fast_msg_len=7, hash_msg_len=130)


def first_message(case):
    """The message of a VERIFY_FAST, or of a VERIFY_AGG's first record."""
    if case.desc.opcode == txn.OPC_VERIFY_FAST:
        return case.memory.read(case.desc.msg_addr, case.desc.msg_len)
    _, addr, length = txn.unpack_pair_record(case.memory.read(case.desc.key_addr, txn.PAIR_RECORD_BYTES))
    return case.memory.read(addr, length)


def status_on_replaced_input(cases, case, old, name):
    """The model's status for a job that took the signature, or the message (of its first record),
    of the job it replaces."""
    memory = txn.HostMemory.from_regions(dict(old.memory.regions() + case.memory.regions()))
    desc = copy.copy(case.desc)
    if name == "signature":
        desc.sig_addr = old.desc.sig_addr
    elif desc.opcode == txn.OPC_VERIFY_FAST:
        desc.msg_addr, desc.msg_len = old.desc.msg_addr, old.desc.msg_len
    else:
        record = memory.read(desc.key_addr, txn.PAIR_RECORD_BYTES)
        old_record = memory.read(old.desc.key_addr, txn.PAIR_RECORD_BYTES)
        memory.write(desc.key_addr, record[:8] + old_record[8:18] + record[18:])
    return txn.run_job(desc, memory, cs.DST_TABLE, table=cases.table).status


def ring_round(cases, prefix, replaced, fast_verifies, out_shift, fast_kfmt, fast_msg_len, hash_msg_len):
    """A VERIFY_FAST, a VERIFY_AGG and a HASH_G2 for ring indices 0 to 2, with messages and
    signatures unlike those of the verify jobs they replace. Both verify jobs run through their
    hash and pairing. The one that verifies would fail on the replaced job's message or
    signature. The other is signed over the replaced job's message, so it would verify on that."""
    old_fast, old_agg = replaced
    dst = cs.DST_TABLE[cs.DST_MAIN]
    secrets = [cases.secret() for _ in range(2 if fast_kfmt == txn.KFMT_AFFINE_TRUSTED else 1)]
    if fast_verifies:
        fast = cases.verify_fast(f"{prefix}_fast", secrets, kfmt=fast_kfmt, msg_len=fast_msg_len)
        pair_secrets = [cases.secret(), cases.secret()]
        messages = [cases.message(48), cases.message(48)]
        signed = [(pair_secrets[0], first_message(old_agg)), (pair_secrets[1], messages[1])]
        agg = cases.verify_agg(f"{prefix}_agg", 2, kfmt=txn.KFMT_AFFINE_TRUSTED, secrets=pair_secrets,
                               messages=messages, signed=signed)
    else:
        hashed = h2c.hash_to_g2(first_message(old_fast), dst, cases.table)
        signature = enc.g2_compress(E2.mul(hashed, sum(secrets) % R_ORDER))
        fast = cases.verify_fast(f"{prefix}_fast", secrets, kfmt=fast_kfmt, msg_len=fast_msg_len,
                                 sig_override=signature)
        agg = cases.verify_agg(f"{prefix}_agg", 1, msg_len=100)
    for case in (fast, agg):
        case.desc.out_addr = case.base + cs.OUT_OFFSET + out_shift
    cases.close(fast, Status.OK if fast_verifies else Status.INVALID)
    cases.close(agg, Status.INVALID if fast_verifies else Status.OK)
    for case, old in ((fast, old_fast), (agg, old_agg)):
        inputs = ("message", "signature") if case.outcome.status == Status.OK else ("message",)
        for name in inputs:
            if status_on_replaced_input(cases, case, old, name) == case.outcome.status:
                raise AssertionError(f"{case.name} keeps its status on the {name} of {old.name}")
    case, _ = cases.hash_job(f"{prefix}_hash", msg_len=hash_msg_len)
    case.desc.out_addr = case.base + cs.OUT_OFFSET + out_shift
    cases.close(case, Status.OK)
    return fast, agg


def unlocked_spec_cases(cases):
    # CHECK_G1 and CHECK_G2 need no loaded constant
    cases.close(check_g2(cases, "g2_unlocked"), Status.OK)
    cases.close(check_g1(cases, "g1_unlocked"), Status.OK)
    case = cases.verify_fast("fast_kfmt_2_unlocked", [cases.secret()])
    case.desc.kfmt = 2
    cases.close(case, Status.INVALID)
    case = cases.verify_fast("fast_len_4097_unlocked", [cases.secret()])
    case.desc.msg_len = 4097
    cases.close(case, Status.BAD_LENGTH)
    case = cases.verify_agg("agg_dst_9_unlocked", 1)
    case.desc.dst_slot = 9
    cases.close(case, Status.BAD_DST)
    cases.close(cases.verify_agg("agg_unlocked_1", 1), Status.NO_CONSTANTS)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 dv/tb/gen_spec_cases.py")
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--seed", type=int, default=31)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    command = f"python3 dv/tb/gen_spec_cases.py --out {args.out} --seed {args.seed}"

    lists = [
        ("top_spec.cases", cs.CaseList(args.seed), spec_cases),
        ("top_spec_unlocked.cases", cs.CaseList(args.seed + 1, consts_locked=False), unlocked_spec_cases),
        ("top_ring_reuse.cases", cs.CaseList(args.seed + 2), ring_reuse_cases),
    ]
    for name, cases, fill in lists:
        fill(cases)
        path = out / name
        cs.write_case_file(path, cases, command)
        lines = path.read_text().split("\n", 1)
        path.write_text(f"// generated by {command}\n" + lines[1])
        print(f"{name}: {len(cases.cases)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
