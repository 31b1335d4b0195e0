import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from hbv_model import cases as cs  # noqa: E402
from hbv_model import corners as cn  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import field as fd  # noqa: E402
from hbv_model import txn  # noqa: E402
from hbv_model.curve import E2  # noqa: E402
from hbv_model.encoding import Status  # noqa: E402
from hbv_model.field import P  # noqa: E402

FILLER_OPCODE = 0x00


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
    for opcode in (0x00, 0x06, 0x80, 0xFF):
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
    case = cases.new("opcode_06_len_4097", 0x06, msg_len=4097, dst_slot=9)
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


def no_pairing_cases(cases):
    cases.close(*cases.hash_job("hash"))
    cases.close(cases.verify_fast("fast", [cases.secret()]), Status.INVALID)
    cases.close(cases.verify_agg("agg", 1), Status.INVALID)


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


def check_g2_cases(cases):
    rng = cases.rng

    def check(name, data, expected=None):
        case = cases.new(name, txn.OPC_CHECK_G2)
        case.desc.sig_addr = case.put(cs.SIG_OFFSET, data)
        cases.close(case, expected)

    # valid signatures, both signs
    for k in range(3):
        point = enc.decode_g2_signature(cases.valid_signature())
        check(f"g2_valid_{k}", enc.g2_compress(point), Status.OK)
        check(f"g2_valid_{k}_negated", enc.g2_compress(E2.neg(point)), Status.OK)

    # y.c1 = 0, so the sign comes from y.c0
    point = g2_point_real_y(rng)
    check("g2_y_c1_zero", enc.g2_compress(point))
    check("g2_y_c1_zero_negated", enc.g2_compress(E2.neg(point)))

    # flags
    valid = cases.valid_signature()
    check("g2_infinity", cn.INFINITY_G2, Status.INFINITY)
    check("g2_infinity_sign_set", cn.with_flags(cn.INFINITY_G2, enc.FLAG_S), Status.BAD_FLAGS)
    check("g2_infinity_x_c1_bit", cn.with_flags(cn.INFINITY_G2, 0x10), Status.BAD_FLAGS)
    check("g2_infinity_x_c0_first_bit", cn.INFINITY_G2[:48] + b"\x80" + bytes(47), Status.BAD_FLAGS)
    check("g2_infinity_last_bit", cn.INFINITY_G2[:95] + b"\x01", Status.BAD_FLAGS)
    check("g2_infinity_compression_clear", cn.with_flags(cn.INFINITY_G2, 0, enc.FLAG_C), Status.BAD_FLAGS)
    check("g2_compression_clear", cn.with_flags(valid, 0, enc.FLAG_C), Status.BAD_FLAGS)
    check("g2_compression_clear_sign_set", cn.with_flags(valid, enc.FLAG_S, enc.FLAG_C), Status.BAD_FLAGS)

    # coordinate range
    check("g2_x_c1_equal_p", cn.raw_x_encoding([P, 5], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check("g2_x_c0_equal_p", cn.raw_x_encoding([5, P], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check("g2_x_c1_all_ones", cn.raw_x_encoding([(1 << 381) - 1, 5], enc.FLAG_C | enc.FLAG_S),
          Status.X_OUT_OF_RANGE)
    check("g2_x_c0_p_plus_1", cn.raw_x_encoding([5, P + 1], enc.FLAG_C), Status.X_OUT_OF_RANGE)
    check("g2_x_p_minus_1", cn.raw_x_encoding([P - 1, P - 1], enc.FLAG_C))

    # curve and subgroup
    for k in range(2):
        x = cn.g2_x_off_curve(rng)
        check(f"g2_not_on_curve_{k}", cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C), Status.NOT_ON_CURVE)
    check("g2_x_zero", cn.raw_x_encoding([0, 0], enc.FLAG_C))
    point = cn.g2_outside_subgroup(rng)
    check("g2_outside_subgroup", enc.g2_compress(point), Status.NOT_IN_SUBGROUP)
    check("g2_outside_subgroup_negated", enc.g2_compress(E2.neg(point)), Status.NOT_IN_SUBGROUP)
    point = cn.g2_of_order(13, rng)
    check("g2_order_13", enc.g2_compress(point), Status.NOT_IN_SUBGROUP)
    check("g2_order_13_negated", enc.g2_compress(E2.neg(point)), Status.NOT_IN_SUBGROUP)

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


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 dv/tb/gen_cases.py")
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--seed", type=int, default=1)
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
