#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import corners  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import field as fd  # noqa: E402
from hbv_model.curve import E2, G1, G1_GEN, G2_GEN  # noqa: E402
from hbv_model.encoding import DecodeError, Status  # noqa: E402
from hbv_model.field import P, R_ORDER  # noqa: E402

ROUTINES = {"screen": 2, "decomp": 3, "subgroup": 4, "key_screen": 5, "sig_pair": 14,
            "screen_n": 17, "batch_check": 18, "batch_init": 19, "batch_sig": 20, "batch_sum": 21}

SCALAR_W = 64
SCALAR_TOP = 1 << (SCALAR_W - 1)

# Cycle watchdog of one run on the ideal executor, with room for four contexts sharing the
# sequencer.
WATCH_BASE = 5_000
WATCH_SCREEN_SIG = 1_000
WATCH_SCREEN_KEY = 300
WATCH_CHECK = 80_000
WATCH_LADDER = 40_000
WATCH_SUM = 15_000


def mont2(value):
    return fd.f2_to_mont(value)


class Run:
    def __init__(self, routine, count=0, pair=0):
        self.routine = routine
        self.count = count
        self.pair = pair
        self.sigs = []  # (x0, x1, sign, infinity) in arrival order
        self.keys = []  # (x, y, infinity) in arrival order
        self.pair_q = []  # (pair, Montgomery x, y) written before the start
        self.scalar = None
        self.status = Status.OK
        self.screen = None  # (non-residue seen, symbols)
        self.store_q = None  # (pair, Montgomery x, y)
        self.store_p = None  # (pair, Montgomery x, y)
        self.sum = None  # affine point that the sum of pair 0 stands for, None at infinity
        self.check_sum = False
        self.flush_after = 0
        self.watchdog = WATCH_BASE

    def lines(self):
        out = [f"run {self.routine} {ROUTINES[self.routine]} {self.count} {self.pair} "
               f"{self.watchdog} {self.flush_after}"]
        for pair, x, y in self.pair_q:
            out.append(f"pairq {pair} {x[0]:x} {x[1]:x} {y[0]:x} {y[1]:x}")
        for x0, x1, sign, infinity in self.sigs:
            out.append(f"sig {x0:x} {x1:x} {int(sign)} {int(infinity)}")
        for x, y, infinity in self.keys:
            out.append(f"key {x:x} {y:x} {int(infinity)}")
        if self.scalar is not None:
            out.append(f"scalar {self.scalar:x}")
        out.append(f"status {self.status}")
        if self.screen is not None:
            out.append(f"screen {int(self.screen[0])} {self.screen[1]}")
        if self.store_q is not None:
            pair, x, y = self.store_q
            out.append(f"storeq {pair} {x[0]:x} {x[1]:x} {y[0]:x} {y[1]:x}")
        if self.store_p is not None:
            pair, x, y = self.store_p
            out.append(f"storep {pair} {x:x} {y:x}")
        if self.check_sum:
            if self.sum is None:
                out.append("sum 1 0 0 0 0")
            else:
                x, y = (mont2(c) for c in self.sum)
                out.append(f"sum 0 {x[0]:x} {x[1]:x} {y[0]:x} {y[1]:x}")
        return out


class Case:
    def __init__(self, name, known="", solo=False):
        self.name = name
        self.known = known
        self.solo = solo
        self.runs = []

    def lines(self):
        out = [f"case {self.name}"]
        if self.known:
            out.append(f"known {self.known}")
        if self.solo:
            out.append("solo")
        for run in self.runs:
            out += run.lines()
        out.append("end")
        return out


# SIGNATURES
# A signature is given by its compressed encoding. The parser puts x.c0 and x.c1 in two slots,
# each with the sign and infinity side bits.

def sig_words(data):
    parsed = enc.parse_g2_compressed(data)
    if parsed is None:
        return (0, 0, False, True)
    (x0, x1), sign = parsed
    return (x0, x1, sign, False)


def raw_signature(x, sign):
    """A compressed signature of any x, on the curve or not."""
    return corners.raw_x_encoding([x[1], x[0]], enc.FLAG_C | (enc.FLAG_S if sign else 0))


def g2_point(rng):
    return E2.mul(G2_GEN, rng.randrange(1, R_ORDER))


def residue(data):
    parsed = enc.parse_g2_compressed(data)
    return parsed is None or fd.f2_is_square(E2.rhs(parsed[0]))


def decode(data):
    try:
        return Status.OK, enc.decode_g2_signature(data)
    except DecodeError as err:
        return err.status, None


def random_scalar(rng):
    return SCALAR_TOP | rng.getrandbits(SCALAR_W - 1)


# TRUSTED KEYS
# A trusted affine key is given by its 96-byte encoding. The parser puts x and y in two slots,
# both with the infinity bit of the encoding, and the infinity encoding as two zero words.

def key_words(data):
    point = enc.parse_g1_uncompressed(data)
    if point is None:
        return (0, 0, True)
    return (point[0], point[1], False)


def key_status(data):
    """The model's status of a trusted key, checked against the curve equation in integers."""
    try:
        enc.decode_g1_key(data, True)
        status = Status.OK
    except DecodeError as err:
        status = err.status
    point = enc.parse_g1_uncompressed(data)
    if point is not None:
        x, y = point
        assert (status == Status.OK) == ((y * y - x * x * x - 4) % P == 0)
    return status


# RUNS

def key_screen_run(keys):
    """The screen stops at the first key that is infinity or off the curve, and takes no
    Legendre symbol."""
    run = Run("key_screen", count=len(keys))
    run.keys = [key_words(data) for data in keys]
    for data in keys:
        run.status = key_status(data)
        if run.status != Status.OK:
            break
    run.screen = (False, 0)
    run.watchdog = WATCH_BASE + WATCH_SCREEN_KEY * len(keys)
    return run


def screen_n_run(sigs):
    run = Run("screen_n", count=len(sigs))
    run.sigs = [sig_words(data) for data in sigs]
    symbols = sum(1 for data in sigs if enc.parse_g2_compressed(data) is not None)
    run.screen = (not all(residue(data) for data in sigs), symbols)
    run.watchdog = WATCH_BASE + WATCH_SCREEN_SIG * len(sigs)
    return run


def check_run(data, pair):
    run = Run("batch_check", count=1, pair=pair)
    run.sigs = [sig_words(data)]
    run.watchdog = WATCH_CHECK
    run.status, point = decode(data)
    if run.status == Status.OK:
        run.store_q = (pair, *(mont2(c) for c in point))
    return run


def init_run():
    run = Run("batch_init")
    run.check_sum = True
    run.sum = None
    return run


def sig_run(pair, scalar, total, preset=None):
    """[scalar] sigma from Q of the pair into the sum. total is the expected sum afterwards."""
    run = Run("batch_sig", count=1, pair=pair)
    run.scalar = scalar
    run.watchdog = WATCH_LADDER
    if preset is not None:
        run.pair_q = [(pair, *(mont2(c) for c in preset))]
    run.check_sum = True
    run.sum = total
    return run


def sum_run(total):
    run = Run("batch_sum")
    run.watchdog = WATCH_SUM
    if total is None:
        run.status = Status.INVALID
        return run
    run.store_q = (0, *(mont2(c) for c in total))
    run.store_p = (0, fd.to_mont(G1_GEN[0]), fd.to_mont(P - G1_GEN[1]))
    return run


def batch_runs(records, checked=False):
    """records: (signature point, scalar). Sigma is preset in Q of pair k + 1, or STOREd there by
    RT_G2_BATCH_CHECK when checked."""
    runs = [init_run()]
    if checked:
        runs += [check_run(enc.g2_compress(point), k + 1) for k, (point, _) in enumerate(records)]
    total = None
    for k, (point, scalar) in enumerate(records):
        total = E2.add(total, E2.mul(point, scalar))
        runs.append(sig_run(k + 1, scalar, total, None if checked else point))
    runs.append(sum_run(total))
    return runs


# CASES

def build_cases(rng):
    cases = []

    # Cases named here run alone first, for the cycle figures.
    solo = {"screen_n_1", "screen_n_9", "check_valid_0", "batch_all_ones", "batch_all_zeros",
            "batch_random_0", "key_screen_1", "key_screen_127"}

    def add(name, runs, known=""):
        case = Case(name, known, name in solo)
        case.runs = runs
        cases.append(case)

    good = [g2_point(rng) for _ in range(12)]
    good_sigs = [enc.g2_compress(point) for point in good]
    bad_x = [corners.g2_x_off_curve(rng) for _ in range(3)]
    non_residue = [raw_signature(x, k % 2 == 1) for k, x in enumerate(bad_x)]
    outside = [corners.g2_outside_subgroup(rng) for _ in range(2)]
    infinity = corners.INFINITY_G2

    # SCREEN OF COUNT SIGNATURES
    add("screen_n_1", [screen_n_run(good_sigs[:1])])
    add("screen_n_1_non_residue", [screen_n_run(non_residue[:1])])
    for n in (4, 5, 9):
        add(f"screen_n_{n}", [screen_n_run(good_sigs[:n])])
        for where, at in (("first", 0), ("middle", n // 2), ("last", n - 1)):
            sigs = list(good_sigs[:n])
            sigs[at] = non_residue[at % len(non_residue)]
            add(f"screen_n_{n}_non_residue_{where}", [screen_n_run(sigs)])
    sigs = list(good_sigs[:9])
    sigs[3] = infinity
    sigs[8] = infinity
    add("screen_n_9_infinity", [screen_n_run(sigs)])
    sigs = [good_sigs[k % len(good_sigs)] for k in range(20)]
    sigs[6] = non_residue[0]
    sigs[13] = infinity
    add("screen_n_20_mixed", [screen_n_run(sigs)])
    sigs = [good_sigs[k % len(good_sigs)] for k in range(127)]
    sigs[126] = non_residue[1]
    add("screen_n_127_non_residue_last", [screen_n_run(sigs)])

    # SIGNATURE CHECK OF A BATCH RECORD
    low = next(p for p in good if not fd.f2_lex_largest(p[1]))
    high = next(p for p in good if fd.f2_lex_largest(p[1]))
    add("check_valid_0", [check_run(enc.g2_compress(low), 1)])
    add("check_valid_1", [check_run(enc.g2_compress(high), 9)])
    add("check_valid_pair_127", [check_run(good_sigs[2], 127)])
    for k, point in enumerate(outside):
        add(f"check_outside_{k}", [check_run(enc.g2_compress(point), 2 + k)])
    add("check_non_residue", [check_run(non_residue[0], 3)])
    add("check_non_residue_sign", [check_run(non_residue[1], 4)])
    add("check_infinity", [check_run(infinity, 5)])

    # [r] SIGMA AND THE SIGNATURE SUM
    add("batch_all_zeros", batch_runs([(good[0], SCALAR_TOP)]))
    add("batch_all_ones", batch_runs([(good[1], (1 << SCALAR_W) - 1)]))
    add("batch_windows_10", batch_runs([(good[2], int("10" * 32, 2))]))
    add("batch_windows_01", batch_runs([(good[3], SCALAR_TOP | int("01" * 32, 2))]))
    add("batch_top_3_then_zeros", batch_runs([(good[4], 3 << (SCALAR_W - 2))]))
    add("batch_low_one", batch_runs([(good[5], SCALAR_TOP | 1)]))
    for k in range(4):
        add(f"batch_random_{k}", batch_runs([(good[6 + k], random_scalar(rng))]))
    add("batch_generator", batch_runs([(G2_GEN, random_scalar(rng))]))
    add("batch_records_5", batch_runs([(good[k], random_scalar(rng)) for k in range(5)]))
    add("batch_records_8", batch_runs([(good[k + 4], random_scalar(rng)) for k in range(8)]))
    add("batch_records_3_checked", batch_runs([(good[k + 5], random_scalar(rng))
                                               for k in range(3)], checked=True))

    # Equal terms meet the doubling case of the complete addition, opposite terms cancel.
    scalar = random_scalar(rng)
    add("batch_equal_terms", batch_runs([(good[0], scalar), (good[0], scalar)]))
    add("batch_cancel", batch_runs([(good[1], scalar), (E2.neg(good[1]), scalar)]))
    add("batch_cancel_then_record", batch_runs([(good[2], scalar), (E2.neg(good[2]), scalar),
                                                (good[3], random_scalar(rng))]))
    add("batch_opposite_other_scalars", batch_runs([(good[4], scalar),
                                                    (E2.neg(good[4]), random_scalar(rng))]))
    add("batch_empty_sum", [init_run(), sum_run(None)])

    # flush in mid-ladder, then a clean batch in the same context
    first = sig_run(1, random_scalar(rng), None, good[5])
    first.check_sum = False
    first.flush_after = 3_000
    add("flush_batch_sig", [init_run(), first] + batch_runs([(good[6], random_scalar(rng))]))

    # routines of single signatures, for the decompression as a subroutine
    decomp = Run("decomp", count=1)
    decomp.sigs = [sig_words(good_sigs[7])]
    decomp.watchdog = WATCH_CHECK
    pair = Run("sig_pair", count=1, pair=1)
    pair.watchdog = WATCH_CHECK
    pair.store_q = (1, *(mont2(c) for c in good[7]))
    pair.store_p = (1, fd.to_mont(G1_GEN[0]), fd.to_mont(P - G1_GEN[1]))
    add("single_decomp_sig_pair", [decomp, pair])
    decomp = Run("decomp", count=1)
    decomp.sigs = [sig_words(non_residue[2])]
    decomp.watchdog = WATCH_CHECK
    decomp.status = Status.NOT_ON_CURVE
    add("single_decomp_non_residue", [decomp])
    sub = Run("subgroup", count=1)
    sub.watchdog = WATCH_CHECK
    sub.status = Status.NOT_IN_SUBGROUP
    decomp = Run("decomp", count=1)
    decomp.sigs = [sig_words(enc.g2_compress(outside[0]))]
    decomp.watchdog = WATCH_CHECK
    add("single_decomp_outside", [decomp, sub])
    screen = Run("screen", count=1)
    screen.sigs = [sig_words(non_residue[0])]
    screen.screen = (True, 1)
    add("single_screen_non_residue", [screen])

    # SCREEN OF COUNT TRUSTED KEYS
    keys = [enc.g1_uncompressed(G1.mul(G1_GEN, rng.randrange(1, R_ORDER))) for _ in range(12)]
    off = []
    while len(off) < 3:
        point = (rng.randrange(P), rng.randrange(P))
        if not G1.on_curve(point):
            off.append(enc.g1_uncompressed(point))
    y_off = enc.g1_uncompressed((G1_GEN[0], (G1_GEN[1] + 1) % P))
    key_infinity = enc.g1_uncompressed(None)
    add("key_screen_1", [key_screen_run(keys[:1])])
    add("key_screen_1_off_curve", [key_screen_run(off[:1])])
    add("key_screen_1_infinity", [key_screen_run([key_infinity])])
    for n in (4, 5, 9):
        add(f"key_screen_{n}", [key_screen_run(keys[:n])])
        for where, at in (("first", 0), ("middle", n // 2), ("last", n - 1)):
            row = list(keys[:n])
            row[at] = off[at % len(off)]
            add(f"key_screen_{n}_off_curve_{where}", [key_screen_run(row)])
    row = list(keys[:9])
    row[3] = key_infinity
    add("key_screen_9_infinity", [key_screen_run(row)])
    row = list(keys[:9])
    row[2] = key_infinity
    row[6] = off[0]
    add("key_screen_infinity_before_off_curve", [key_screen_run(row)])
    row = list(keys[:9])
    row[2] = off[1]
    row[6] = key_infinity
    add("key_screen_off_curve_before_infinity", [key_screen_run(row)])
    add("key_screen_y_off_by_one", [key_screen_run(keys[:5] + [y_off])])
    add("key_screen_zero_coordinates", [key_screen_run(keys[:2] + [enc.g1_uncompressed((0, 0))])])
    negated = [enc.g1_uncompressed(G1.neg(enc.parse_g1_uncompressed(data))) for data in keys[:3]]
    add("key_screen_negated", [key_screen_run(negated)])
    outside_keys = [enc.g1_uncompressed(corners.g1_outside_subgroup(rng)) for _ in range(2)]
    add("key_screen_outside_subgroup",
        [key_screen_run(outside_keys + [enc.g1_uncompressed(corners.G1_ORDER3)] + keys[:2])])
    row = [keys[k % len(keys)] for k in range(127)]
    add("key_screen_127", [key_screen_run(row)])
    row[126] = off[2]
    add("key_screen_127_off_curve_last", [key_screen_run(row)])
    row = [keys[k % len(keys)] for k in range(21)]
    row[0] = off[1]
    add("key_screen_21_off_curve_first", [key_screen_run(row)])

    # flush in mid-screen, then a clean screen in the same context
    first = key_screen_run([keys[k % len(keys)] for k in range(60)])
    first.flush_after = 400
    add("flush_key_screen", [first, key_screen_run(keys[:6])])

    return cases


def main():
    parser = argparse.ArgumentParser(description="Writes the G2 microcode vectors.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = build_cases(rng)
    lines = [f"// written by dv/units/g2/gen_g2_vectors.py --seed {args.seed}"]
    for case in cases:
        lines += case.lines()
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "g2.vectors").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
