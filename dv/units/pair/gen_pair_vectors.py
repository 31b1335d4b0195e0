#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import field as fd  # noqa: E402
from hbv_model import pairing as pr  # noqa: E402
from hbv_model.curve import E2, G1, G1_GEN, g2_clear_cofactor  # noqa: E402
from hbv_model.field import P, R_ORDER  # noqa: E402

# record: pairs, expected status, then per pair P, Q and [|x|]Q, then f after the Miller loop and
# the final exponentiation cubed
STATUS = {"OK": 0, "INVALID": 1, "INFINITY": 6}
ZERO_POINT = ((0, 0), (0, 0))


def g2_point(rng):
    while True:
        x = (rng.randrange(P), rng.randrange(P))
        y = fd.f2_sqrt(E2.rhs(x))
        if y is None:
            continue
        point = g2_clear_cofactor((x, y))
        if point is not None:
            return point


def g1_point(rng):
    return G1.mul(G1_GEN, rng.randrange(1, R_ORDER))


def record(pairs, status):
    words = [len(pairs), STATUS[status]]
    for p_point, q_point in pairs:
        words += [fd.to_mont(v) for v in p_point]
        (qx0, qx1), (qy0, qy1) = q_point
        words += [fd.to_mont(v) for v in (qx0, qx1, qy0, qy1)]
        if status == "INFINITY":
            words += [0, 0, 0, 0]
        else:
            (tx0, tx1), (ty0, ty1) = E2.mul(q_point, -pr.X_PARAM)
            words += [fd.to_mont(v) for v in (tx0, tx1, ty0, ty1)]
    if status == "INFINITY":
        return words + [0] * 24
    f = pr.miller_loop(pairs)
    final = pr.final_exponentiation(f)
    cube = fd.f12_mul(final, fd.f12_mul(final, final))
    assert fd.f12_is_one(cube) == (status == "OK")
    for value in (f, cube):
        for c0, c1 in value:
            words += [fd.to_mont(c0), fd.to_mont(c1)]
    return words


def bilinear_set(rng, count, generator=False):
    """count pairs whose pairing product is one: (a_i P, b_i Q) and (-(sum a_i b_i) P, Q)."""
    p_point = G1_GEN if generator else g1_point(rng)
    q_point = g2_point(rng)
    pairs = []
    total = 0
    for _ in range(count - 1):
        a = rng.randrange(1, 1 << 64)
        b = rng.randrange(1, 1 << 64)
        pairs.append((G1.mul(p_point, a), E2.mul(q_point, b)))
        total += a * b
    pairs.append((G1.mul(p_point, -total % R_ORDER), q_point))
    rng.shuffle(pairs)
    return pairs


def short_cases(rng):
    cases = []
    p_point, q_point = g1_point(rng), g2_point(rng)
    cases.append(("1 pair", [(p_point, q_point)], "INVALID"))

    a = rng.randrange(2, R_ORDER)
    cases.append(("e(aP, Q) e(-P, aQ)", [(G1.mul(p_point, a), q_point),
                                          (G1.neg(p_point), E2.mul(q_point, a))], "OK"))
    cases.append(("generator and its negation", [(G1_GEN, q_point), (G1.neg(G1_GEN), q_point)], "OK"))
    cases.append(("scalar with one bit changed", [(G1.mul(p_point, a), q_point),
                                                  (G1.neg(p_point), E2.mul(q_point, a ^ 1))], "INVALID"))
    flipped = (G1.mul(p_point, a)[0] ^ (1 << 17), G1.mul(p_point, a)[1])
    cases.append(("P.x with one bit changed", [(flipped, q_point),
                                               (G1.neg(p_point), E2.mul(q_point, a))], "INVALID"))
    cases.append(("2 random pairs", [(g1_point(rng), g2_point(rng)) for _ in range(2)], "INVALID"))
    cases.append(("16 pairs, bilinear", bilinear_set(rng, 16), "OK"))
    cases.append(("16 random pairs", [(g1_point(rng), g2_point(rng)) for _ in range(16)], "INVALID"))
    cases.append(("3 pairs, bilinear with the generator", bilinear_set(rng, 3, generator=True), "OK"))

    pairs = bilinear_set(rng, 10)
    pairs[7] = (pairs[7][0], ZERO_POINT)
    cases.append(("Q of pair 7 at (0, 0)", pairs, "INFINITY"))
    pairs = bilinear_set(rng, 2)
    pairs[0] = ((0, 0), pairs[0][1])
    cases.append(("P of pair 0 at (0, 0)", pairs, "INFINITY"))
    return cases


def long_cases(rng):
    return [("128 pairs, bilinear", bilinear_set(rng, 128), "OK"),
            ("128 pairs, one changed", None, "INVALID")]


def main():
    parser = argparse.ArgumentParser(description="Writes the pairing unit test cases with expected values from the reference model.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", action="store_true", help="the 128-pair cases")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    if args.long:
        cases = long_cases(rng)
        pairs = list(cases[0][1])
        pairs[100] = (G1.mul(pairs[100][0], 2), pairs[100][1])
        cases[1] = (cases[1][0], pairs, cases[1][2])
    else:
        cases = short_cases(rng)

    with (args.out / "cases.hex").open("w") as handle:
        for _, pairs, status in cases:
            handle.write("\n".join(f"{word:096x}" for word in record(pairs, status)) + "\n")
    (args.out / "case_names.txt").write_text("\n".join(name for name, _, _ in cases) + "\n")


if __name__ == "__main__":
    main()
