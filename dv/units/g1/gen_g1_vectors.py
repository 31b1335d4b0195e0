#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import corners  # noqa: E402
from hbv_model import drbg  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import field as fd  # noqa: E402
from hbv_model.curve import BETA, G1, G1_GEN, g1_to_projective  # noqa: E402
from hbv_model.encoding import DecodeError, Status  # noqa: E402
from hbv_model.field import P, R_ORDER, X_PARAM  # noqa: E402

ROUTINES = {"screen": 5, "decomp": 6, "subgroup": 7, "aggregate": 8, "affine": 9, "pair_key": 13,
            "hash_out": 16, "batch_key": 22}

# registers of the two isogeny images handed over by the map unit
IMAGE_REGISTERS = (0, 24)

H_EFF = 1 - X_PARAM

# Cycle watchdog of one run on the ideal executor, with room for four contexts sharing the
# sequencer: a base, and a cost per key by format.
WATCH_BASE = 20_000
WATCH_SCREEN_KEY = 1_000
WATCH_AFFINE_KEY = 2_000
WATCH_COMPRESSED_KEY = 40_000
WATCH_FINISH = 20_000
WATCH_HASH_OUT = 5_000
WATCH_BATCH_KEY = 40_000

# Every batch scalar has bit 63 set.
SCALAR_TOP = 1 << 63
SCALAR_MAX = (1 << 64) - 1


def mont(value):
    return fd.to_mont(value % P)


class Run:
    def __init__(self, routine, count=0, affine=False, pair=0):
        self.routine = routine
        self.count = count
        self.affine = affine
        self.pair = pair
        self.words = []  # (value, sign, infinity) in slot order
        self.status = Status.OK
        self.screen = None  # (non-residue seen, symbols)
        self.point = None  # P registers after decompression, Montgomery
        self.store = None  # P words of the pair slot, Montgomery
        self.out = None  # result words x, y, canonical
        self.flush_after = 0
        self.watchdog = WATCH_BASE
        self.presets = []  # (register, Montgomery value) written before the start
        self.scalar = None  # (scalar, cycles after the start or 0 before it, failure response first)
        self.pair_in = None  # P words of the pair slot before the start, Montgomery

    def lines(self):
        out = [f"run {self.routine} {ROUTINES[self.routine]} {self.count} {int(self.affine)} "
               f"{self.pair} {self.watchdog} {self.flush_after}"]
        for register, value in self.presets:
            out.append(f"preset {register} {value:x}")
        if self.scalar is not None:
            out.append(f"scalar {self.scalar[0]:x} {self.scalar[1]} {int(self.scalar[2])}")
        if self.pair_in is not None:
            out.append(f"pair_in {self.pair_in[0]:x} {self.pair_in[1]:x}")
        for value, sign, infinity in self.words:
            out.append(f"lb {value:x} {int(sign)} {int(infinity)}")
        out.append(f"status {self.status}")
        if self.screen is not None:
            out.append(f"screen {int(self.screen[0])} {self.screen[1]}")
        if self.point is not None:
            out.append(f"point {self.point[0]:x} {self.point[1]:x}")
        if self.store is not None:
            out.append(f"store {self.store[0]:x} {self.store[1]:x}")
        if self.out is not None:
            out.append(f"out {self.out[0]:x} {self.out[1]:x}")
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


# KEYS

def compressed_words(point):
    data = enc.g1_compress(point)
    parsed = enc.parse_g1_compressed(data)
    if parsed is None:
        return [(0, False, True)], data
    x, sign = parsed
    return [(x, sign, False)], data


def raw_compressed(x, sign):
    """A compressed key of any x below p, on the curve or not."""
    data = bytearray(x.to_bytes(48, "big"))
    data[0] |= enc.FLAG_C | (enc.FLAG_S if sign else 0)
    return [(x, sign, False)], bytes(data)


def affine_words(point):
    data = enc.g1_uncompressed(point)
    parsed = enc.parse_g1_uncompressed(data)
    if parsed is None:
        return [(0, False, True), (0, False, True)], data
    x, y = parsed
    return [(x, False, False), (y, False, False)], data


def pass2_parse(data):
    """The second pass loads x and the sign only, so the infinity encoding reads as (0, clear)."""
    parsed = enc.parse_g1_compressed(data)
    return (0, False) if parsed is None else parsed


def decode(data, affine):
    """A key as the second pass sees it, once the screen has passed it."""
    try:
        if affine:
            return Status.OK, enc.decode_g1_key(data, True)
        point = enc.decompress_g1(pass2_parse(data))
        if not G1.in_subgroup(point):
            return Status.NOT_IN_SUBGROUP, None
        return Status.OK, point
    except DecodeError as err:
        return err.status, None


def subgroup_point(rng):
    return G1.mul(G1_GEN, rng.randrange(1, R_ORDER))


# The model tests membership by [r]P. The unit uses sigma(P) = -[x^2]P with sigma(x, y) =
# (beta x, y), so the relation and the cube root are checked here from the model's primitives.
def check_sigma(rng):
    for _ in range(4):
        point = subgroup_point(rng)
        assert (BETA * point[0] % P, point[1]) == G1.neg(G1.mul(point, X_PARAM * X_PARAM))
    assert pow(BETA, 3, P) == 1 and BETA != 1
    for _ in range(4):
        point = corners.g1_outside_subgroup(rng)
        assert (BETA * point[0] % P, point[1]) != G1.neg(G1.mul(point, X_PARAM * X_PARAM))
    order3 = corners.G1_ORDER3
    assert (BETA * order3[0] % P, order3[1]) != G1.neg(G1.mul(order3, X_PARAM * X_PARAM))


# RUNS

def screen_run(keys, affine=False):
    """keys: list of (words, data). The first infinity key ends the screen, and so does the
    first affine key off the curve. Affine keys take no Legendre symbol."""
    run = Run("screen", count=len(keys), affine=affine)
    nonres = False
    symbols = 0
    for words, data in keys:
        run.words += words
        if affine:
            try:
                enc.decode_g1_key(data, True)
            except DecodeError as err:
                run.status = err.status
                break
            continue
        if enc.parse_g1_compressed(data) is None:
            run.status = Status.INFINITY
            break
        symbols += 1
        if not fd.fp_is_square(G1.rhs(words[0][0])):
            nonres = True
    run.screen = (nonres, symbols)
    run.watchdog = WATCH_BASE + WATCH_SCREEN_KEY * len(keys)
    return run


def decomp_runs(words, data):
    """Decompression, then the subgroup check when it passes."""
    runs = []
    run = Run("decomp", count=1)
    run.words = list(words)
    run.watchdog = WATCH_BASE + WATCH_COMPRESSED_KEY // 2
    try:
        point = enc.decompress_g1(pass2_parse(data))
    except DecodeError as err:
        run.status = err.status
        return [run]
    run.point = (mont(point[0]), mont(point[1]))
    runs.append(run)
    sub = Run("subgroup", count=1)
    sub.watchdog = WATCH_BASE + WATCH_COMPRESSED_KEY
    sub.status = Status.OK if G1.in_subgroup(point) else Status.NOT_IN_SUBGROUP
    runs.append(sub)
    return runs


def check_g1_runs(words, data):
    """CHECK_G1: screen, decompression, subgroup check. A non-residue fails the job in the
    screen, from the Legendre lane."""
    screen = screen_run([(words, data)])
    if screen.status != Status.OK or screen.screen[0]:
        return [screen]
    return [screen] + decomp_runs(words, data)


def aggregate_runs(keys, affine, pair=1):
    run = Run("aggregate", count=len(keys), affine=affine, pair=pair)
    per_key = WATCH_AFFINE_KEY if affine else WATCH_COMPRESSED_KEY
    run.watchdog = WATCH_BASE + WATCH_FINISH + per_key * len(keys)
    points = []
    status = Status.OK
    for words, data in keys:
        run.words += words
        if status == Status.OK:
            status, point = decode(data, affine)
            points.append(point)
    if status == Status.OK and G1.sum(points) is None:
        status = Status.INFINITY
    run.status = status
    if status != Status.OK:
        return [run]
    total = G1.sum(points)
    out = Run("affine", pair=pair)
    out.watchdog = WATCH_BASE
    out.store = (mont(total[0]), mont(total[1]))
    return [run, out]


def pair_key_run(words, data, affine, pair):
    run = Run("pair_key", count=1, affine=affine, pair=pair)
    run.words = list(words)
    run.watchdog = WATCH_BASE + (WATCH_AFFINE_KEY if affine else WATCH_COMPRESSED_KEY)
    run.status, point = decode(data, affine)
    if run.status == Status.OK:
        run.store = (mont(point[0]), mont(point[1]))
    return run


def projective(point, rng, scale):
    """Homogeneous coordinates of an affine point, or (0 : 1 : 0), times a random factor."""
    factor = rng.randrange(1, P) if scale else 1
    return tuple(value * factor % P for value in g1_to_projective(point))


def hash_out_run(images, rng, scale=True):
    """Sum of two points of E1 given as isogeny images, cleared by h_eff. A result at infinity
    is stored as two zero words."""
    run = Run("hash_out")
    run.watchdog = WATCH_BASE + WATCH_HASH_OUT
    for base, point in zip(IMAGE_REGISTERS, images):
        assert G1.on_curve(point)
        for k, value in enumerate(projective(point, rng, scale)):
            run.presets.append((base + k, mont(value)))
    result = G1.mul(G1.add(*images), H_EFF)
    assert G1.on_curve(result) and G1.in_subgroup(result)
    run.out = (0, 0) if result is None else result
    return run


def batch_key_run(point, scalar, pair, affine=True, delay=0, fail_first=False, preset=True):
    """[r] pk of a batch record from P of its pair, back into the same words. preset=False
    takes the key that an earlier run of the case stored there."""
    assert scalar >> 63 == 1 and scalar <= SCALAR_MAX
    run = Run("batch_key", count=1, affine=affine, pair=pair)
    run.scalar = (scalar, delay, fail_first)
    run.watchdog = WATCH_BASE + WATCH_BATCH_KEY + delay
    if preset:
        run.pair_in = (mont(point[0]), mont(point[1]))
    result = G1.mul(point, scalar)
    if result is None:
        run.status = Status.INFINITY
    else:
        run.store = (mont(result[0]), mont(result[1]))
    return run


def scalar_with_residue(rng, modulus, residue):
    while True:
        scalar = rng.getrandbits(64) | SCALAR_TOP
        if scalar % modulus == residue:
            return scalar


def drbg_scalars(rng, count):
    """Scalars as the block's DRBG gives them, from a seed drawn here."""
    stream = drbg.HashDrbg()
    stream.instantiate(rng.randbytes(drbg.ENTROPY_BYTES), rng.randbytes(drbg.NONCE_BYTES))
    return [stream.generate_scalar() for _ in range(count)]


def order_point(order, rng):
    """A point of E1 of exactly the given prime order."""
    point, full = corners.g1_torsion_point(order, rng)
    point = G1.mul(point, full // order)
    assert point is not None and G1.mul(point, order) is None
    return point


# CASES

def build_cases(rng):
    cases = []

    # Cases named here run alone first, for the cycle figures.
    solo = {"screen_one", "check_sign_set", "agg_c_2", "agg_a_64", "agg_a_128", "pair_key_c_1",
            "pair_key_a_2", "screen_a_1", "screen_a_64", "screen_a_128", "hash_out_e1_0",
            "hash_out_both_infinity", "batch_key_2_63", "batch_key_max", "batch_key_random_0",
            "batch_key_random_1", "batch_key_drbg_0"}

    def add(name, runs, known=""):
        case = Case(name, known, name in solo)
        case.runs = runs
        cases.append(case)

    good = [subgroup_point(rng) for _ in range(6)]
    low = next(p for p in (subgroup_point(rng) for _ in range(64)) if p[1] <= fd.HALF_P)
    high = next(p for p in (subgroup_point(rng) for _ in range(64)) if p[1] > fd.HALF_P)
    outside = [corners.g1_outside_subgroup(rng) for _ in range(3)]
    bad_x = corners.g1_x_off_curve(rng)
    infinity = compressed_words(None)
    order3_low = compressed_words(corners.G1_ORDER3)
    order3_high = compressed_words(G1.neg(corners.G1_ORDER3))

    # screen
    add("screen_one", [screen_run([compressed_words(good[0])])])
    add("screen_non_residue", [screen_run([raw_compressed(bad_x, False)])])
    add("screen_infinity", [screen_run([infinity])])
    # The screen goes on past a non-residue and stops at infinity. The job would complete
    # NOT_ON_CURVE, because the Legendre lane fails it before the barrier leaves the queue.
    mixed = [compressed_words(subgroup_point(rng)) for _ in range(20)]
    mixed[6] = raw_compressed(bad_x, True)
    mixed[13] = infinity
    add("screen_20_mixed", [screen_run(mixed)])
    add("screen_infinity_last", [screen_run(mixed[14:] + [infinity])])
    # the screen ends in every slot of its block of eight
    for n in range(2, 9):
        add(f"screen_{n}", [screen_run(mixed[:n])])

    # CHECK_G1 order: screen, decompression, subgroup check
    add("check_sign_clear", check_g1_runs(*compressed_words(low)))
    add("check_sign_set", check_g1_runs(*compressed_words(high)))
    add("check_infinity", check_g1_runs(*infinity))
    add("check_non_residue", check_g1_runs(*raw_compressed(bad_x, False)))
    add("decomp_non_residue", decomp_runs(*raw_compressed(bad_x, False)))
    add("decomp_non_residue_sign", decomp_runs(*raw_compressed(bad_x, True)))
    add("check_order3_sign_set", check_g1_runs(*order3_high))
    add("check_order3_sign_clear", check_g1_runs(*order3_low))

    # an infinity key rewritten after the screen reads as (0, 2) in the second pass
    add("decomp_infinity_unscreened", decomp_runs(*infinity))
    # the point at infinity given straight to the subgroup check, (0 : 1 : 0) in PX, PY, PZ
    sub = Run("subgroup", count=1)
    sub.presets = [(48, 0), (49, mont(1)), (50, 0)]
    sub.watchdog = WATCH_BASE + WATCH_COMPRESSED_KEY
    sub.status = Status.NOT_IN_SUBGROUP
    add("subgroup_infinity", [sub])
    for k, point in enumerate(outside):
        add(f"check_outside_{k}", check_g1_runs(*compressed_words(point)))

    # aggregation of compressed keys
    comp = [compressed_words(p) for p in good]
    add("agg_c_1", aggregate_runs(comp[:1], False))
    add("agg_c_2", aggregate_runs(comp[:2], False))
    add("agg_c_9", aggregate_runs([compressed_words(subgroup_point(rng)) for _ in range(9)], False))
    # The last key in every slot of a block. Eight keys leave the second block of level 3
    # empty, so its first key exits.
    for n in range(4, 9):
        add(f"agg_c_{n}", aggregate_runs([comp[k % len(comp)] for k in range(n)], False))
    add("agg_c_cancel", aggregate_runs([comp[0], compressed_words(G1.neg(good[0]))], False))
    add("agg_c_cancel_then_key",
        aggregate_runs([comp[1], compressed_words(G1.neg(good[1])), comp[2]], False))
    add("agg_c_double", aggregate_runs([comp[3], comp[3]], False))
    with_infinity = [comp[0], comp[1], infinity, comp[2]]
    add("agg_c_infinity", [screen_run(with_infinity)])
    add("agg_c_infinity_unscreened", aggregate_runs(with_infinity, False))
    add("agg_c_non_residue", aggregate_runs([comp[0], comp[1], comp[2],
                                             raw_compressed(bad_x, False)], False))
    add("agg_c_outside", aggregate_runs([comp[4], compressed_words(outside[0]), comp[5]], False))
    add("agg_c_order3", aggregate_runs([comp[4], order3_high], False))
    add("agg_c_repeat_128", aggregate_runs([comp[5]] * 128, False))

    # aggregation of affine keys
    aff = [affine_words(subgroup_point(rng)) for _ in range(128)]
    add("agg_a_1", aggregate_runs(aff[:1], True))
    add("agg_a_2", aggregate_runs(aff[:2], True))
    add("agg_a_64", aggregate_runs(aff[:64], True))
    add("agg_a_127", aggregate_runs(aff[:127], True))
    add("agg_a_128", aggregate_runs(aff, True))
    add("agg_a_repeat_128", aggregate_runs([aff[7]] * 128, True))
    neg = affine_words(G1.neg(enc.decode_g1_key(aff[3][1], True)))
    add("agg_a_cancel", aggregate_runs([aff[3], neg], True))
    add("agg_a_cancel_in_17", aggregate_runs(aff[10:18] + [neg] + aff[18:25] + [aff[3]], True))
    off = affine_words((good[0][0], (good[0][1] + 1) % P))
    add("agg_a_off_curve", aggregate_runs(aff[:5] + [off], True))
    add("agg_a_infinity", aggregate_runs(aff[:3] + [affine_words(None)] + aff[3:4], True))
    add("agg_a_outside_subgroup", aggregate_runs([aff[0], affine_words(outside[1])], True))

    # Affine rejections are gathered over every key, and the first rejected key decides.
    inf_a = affine_words(None)
    add("agg_a_off_curve_then_infinity", aggregate_runs([aff[0], off, aff[1], inf_a], True))
    add("agg_a_infinity_then_off_curve", aggregate_runs([aff[0], inf_a, off, aff[1]], True))
    add("agg_a_off_curve_first", aggregate_runs([off] + aff[:20], True))
    add("agg_a_128_off_curve_last", aggregate_runs(aff[:127] + [off], True))
    add("agg_a_64_infinity_at_40", aggregate_runs(aff[:40] + [inf_a] + aff[41:64], True))
    add("agg_a_cancel_then_off_curve", aggregate_runs([aff[3], neg, off], True))

    # screen of affine keys, which stops at the first infinity or off-curve key
    add("screen_a_1", [screen_run(aff[:1], True)])
    add("screen_a_2", [screen_run(aff[:2], True)])
    add("screen_a_3", [screen_run(aff[:3], True)])
    add("screen_a_64", [screen_run(aff[:64], True)])
    add("screen_a_128", [screen_run(aff, True)])
    add("screen_a_off_curve_first", [screen_run([off] + aff[:20], True)])
    add("screen_a_128_off_curve_last", [screen_run(aff[:127] + [off], True)])
    add("screen_a_infinity", [screen_run(aff[:3] + [inf_a] + aff[3:8], True)])
    add("screen_a_128_infinity_last", [screen_run(aff[:127] + [inf_a], True)])
    add("screen_a_off_curve_then_infinity", [screen_run([aff[0], off, inf_a, aff[1]], True)])
    add("screen_a_infinity_then_off_curve", [screen_run([aff[0], aff[1], inf_a, off], True)])
    add("screen_a_off_curve_at_6", [screen_run(aff[20:26] + [off] + aff[26:30], True)])
    # Coordinates of a point on the curve under the infinity bit, which parse would refuse: the
    # bit alone must decide.
    flagged = [(aff[9][0][0][0], False, True), aff[9][0][1]]
    add("screen_a_infinity_bit_only", [screen_run(aff[:5] + [(flagged, inf_a[1])], True)])
    add("screen_a_outside_subgroup", [screen_run([aff[0], affine_words(outside[1]), aff[1]],
                                                 True)])

    # keys of pairs
    add("pair_key_c_1", [pair_key_run(*comp[0], False, 1)])
    add("pair_key_c_9", [pair_key_run(*comp[1], False, 9)])
    add("pair_key_c_127", [pair_key_run(*compressed_words(high), False, 127)])
    add("pair_key_a_2", [pair_key_run(*aff[5], True, 2)])
    add("pair_key_a_off_curve", [pair_key_run(*off, True, 3)])
    add("pair_key_a_infinity", [pair_key_run(*affine_words(None), True, 4)])
    add("pair_key_c_infinity", [screen_run([infinity])])
    add("pair_key_c_infinity_unscreened", [pair_key_run(*infinity, False, 5)])
    add("pair_key_c_outside", [pair_key_run(*compressed_words(outside[2]), False, 6)])
    add("pair_key_c_non_residue", [pair_key_run(*raw_compressed(bad_x, True), False, 7)])

    # hash output: images on E1, mostly outside G1, in random projective scaling
    e1 = [corners.random_g1_point(rng) for _ in range(6)]
    for k in range(4):
        add(f"hash_out_e1_{k}", [hash_out_run(e1[k:k + 2], rng)])
    add("hash_out_e1_unscaled", [hash_out_run(e1[4:6], rng, scale=False)])
    add("hash_out_g1", [hash_out_run([good[0], good[1]], rng)])
    add("hash_out_image0_infinity", [hash_out_run([None, e1[0]], rng, scale=False)])
    add("hash_out_image1_infinity", [hash_out_run([e1[1], None], rng)])
    add("hash_out_both_infinity", [hash_out_run([None, None], rng, scale=False)])
    add("hash_out_both_infinity_scaled", [hash_out_run([None, None], rng)])
    add("hash_out_equal", [hash_out_run([e1[2], e1[2]], rng)])
    add("hash_out_opposite", [hash_out_run([e1[3], G1.neg(e1[3])], rng)])
    add("hash_out_opposite_g1", [hash_out_run([good[2], G1.neg(good[2])], rng)])

    # Points of small order are cleared to infinity, and their partial sums reach infinity
    # inside the ladder.
    order3 = corners.G1_ORDER3
    torsion11, _ = corners.g1_torsion_point(11, rng)
    add("hash_out_order3", [hash_out_run([order3, None], rng)])
    add("hash_out_order3_pair", [hash_out_run([order3, order3], rng)])
    add("hash_out_order3_plus_g1", [hash_out_run([order3, good[3]], rng)])
    add("hash_out_sum_order3", [hash_out_run([G1.add(e1[4], order3), G1.neg(e1[4])], rng)])
    add("hash_out_order11", [hash_out_run([torsion11, G1.neg(order3)], rng)])
    add("hash_out_order11_plus_e1", [hash_out_run([e1[5], torsion11], rng)])

    # Scaled keys of batch records. Each window of the scalar is a digit 0 to 3, and the patterns
    # give runs of every digit, zero windows first and last, and a top window of 2 or 3.
    windows = {
        "2_63": SCALAR_TOP,
        "max": SCALAR_MAX,
        "top_3_zeros": 0xC000000000000000,
        "top_2_last_1": SCALAR_TOP | 1,
        "top_2_last_3": SCALAR_TOP | 3,
        "zeros_then_ones": SCALAR_TOP | 0xFFFFFFFF,
        "ones_then_zeros": 0xFFFFFFFF00000000,
        "digits_1": SCALAR_TOP | 0x5555555555555555,
        "digits_2": 0xAAAAAAAAAAAAAAAA,
        "digits_3_0": 0xCCCCCCCCCCCCCCCC,
        "digits_0_3": SCALAR_TOP | 0x3333333333333333,
        "digits_mixed": SCALAR_TOP | 0x1B1B1B1B1B1B1B1B,
    }
    for k, (name, scalar) in enumerate(windows.items()):
        # the measured cases have their scalar before the start
        delay = 0 if k % 2 == 0 or k < 2 else rng.randrange(1, 4_000)
        add(f"batch_key_{name}", [batch_key_run(subgroup_point(rng), scalar, rng.randrange(1, 128),
                                                delay=delay, fail_first=k % 3 == 1)])
    for k in range(4):
        add(f"batch_key_random_{k}",
            [batch_key_run(subgroup_point(rng), rng.getrandbits(64) | SCALAR_TOP,
                           rng.randrange(1, 128), delay=0 if k < 2 else rng.randrange(1, 4_000))])
    for k, scalar in enumerate(drbg_scalars(rng, 3)):
        add(f"batch_key_drbg_{k}",
            [batch_key_run(subgroup_point(rng), scalar, rng.randrange(1, 128), delay=k * 1_500)])

    # Trusted affine keys outside G1 pass the on-curve check alone. (0, 2) has order 3, so its
    # multiple is infinity exactly when 3 divides r, and so is the table entry 3P.
    for residue in range(3):
        add(f"batch_key_order3_r{residue}",
            [batch_key_run(order3, scalar_with_residue(rng, 3, residue), 1 + 40 * residue)])
    add("batch_key_order3_2_63", [batch_key_run(order3, SCALAR_TOP, 2)])
    add("batch_key_order3_max", [batch_key_run(order3, SCALAR_MAX, 3, delay=2_500)])
    add("batch_key_order3_top_3", [batch_key_run(order3, 0xC000000000000000, 4)])
    add("batch_key_order3_neg", [batch_key_run(G1.neg(order3), scalar_with_residue(rng, 3, 1), 5)])
    order11 = order_point(11, rng)
    for residue in (0, 1, 10):
        add(f"batch_key_order11_r{residue}",
            [batch_key_run(order11, scalar_with_residue(rng, 11, residue), 60 + residue)])
    add("batch_key_order3_plus_g1",
        [batch_key_run(G1.add(order3, good[4]), scalar_with_residue(rng, 3, 0), 70)])
    add("batch_key_e1", [batch_key_run(e1[0], rng.getrandbits(64) | SCALAR_TOP, 71)])

    # Checks phase then record: the key checked and stored as P of its pair, then scaled there.
    record_c = subgroup_point(rng)
    record_a = subgroup_point(rng)
    add("batch_record_c_17", [pair_key_run(*compressed_words(record_c), False, 17),
                              batch_key_run(record_c, rng.getrandbits(64) | SCALAR_TOP, 17,
                                            affine=False, preset=False)])
    add("batch_record_a_66", [pair_key_run(*affine_words(record_a), True, 66),
                              batch_key_run(record_a, rng.getrandbits(64) | SCALAR_TOP, 66,
                                            delay=1_000, preset=False)])
    add("batch_record_a_order3_9", [pair_key_run(*affine_words(order3), True, 9),
                                    batch_key_run(order3, scalar_with_residue(rng, 3, 0), 9,
                                                  preset=False)])
    add("batch_record_a_order11_30", [pair_key_run(*affine_words(order11), True, 30),
                                      batch_key_run(order11, scalar_with_residue(rng, 11, 3), 30,
                                                    preset=False)])
    add("batch_check_c_3", [pair_key_run(*compressed_words(subgroup_point(rng)), False, 3)])
    add("batch_check_c_outside_12",
        [pair_key_run(*compressed_words(corners.g1_outside_subgroup(rng)), False, 12)])
    add("batch_check_a_5", [pair_key_run(*affine_words(subgroup_point(rng)), True, 5)])
    add("batch_check_a_outside_100",
        [pair_key_run(*affine_words(corners.g1_outside_subgroup(rng)), True, 100)])
    add("batch_check_a_off_curve_41", [pair_key_run(*off, True, 41)])

    # A flush during the ladder, or while the routine waits for its scalar, clears the register.
    scaled = batch_key_run(good[5], rng.getrandbits(64) | SCALAR_TOP, 8)
    scaled.flush_after = 3_000
    scaled.store = None
    scaled.status = Status.OK
    waiting = batch_key_run(good[5], SCALAR_TOP, 8)
    waiting.scalar = None
    waiting.flush_after = 2_000
    waiting.store = None
    waiting.status = Status.OK
    add("flush_batch_key", [scaled, batch_key_run(good[1], SCALAR_MAX, 8)])
    add("flush_batch_key_waiting", [waiting, batch_key_run(good[2], SCALAR_TOP | 5, 8)])

    # flush in mid-routine, then a clean run in the same context
    for routine, first, after in (("aggregate", aggregate_runs(comp[:3], False)[0], 2_000),
                                  ("screen", screen_run(mixed[:13]), 300),
                                  ("screen_a", screen_run(aff[:30], True), 600),
                                  ("decomp", decomp_runs(*comp[2])[0], 1_000)):
        first.flush_after = after
        first.status = Status.OK
        first.point = first.store = first.screen = None
        add(f"flush_{routine}", [first] + aggregate_runs(comp[1:3], False))

    return cases


def main():
    parser = argparse.ArgumentParser(description="Writes the G1 microcode vectors.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    check_sigma(rng)
    cases = build_cases(rng)
    lines = [f"// written by dv/units/g1/gen_g1_vectors.py --seed {args.seed}",
             f"beta {mont(BETA):x}"]
    for case in cases:
        lines += case.lines()
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "g1.vectors").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
