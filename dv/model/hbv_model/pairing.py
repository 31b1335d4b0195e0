import argparse
import random
import sys

from . import field as fd
from .curve import E2, G1, G1_GEN, B_G2
from .field import P, R_ORDER, X_PARAM

ABS_X = -X_PARAM
MILLER_BITS = [int(bit) for bit in bin(ABS_X)[3:]]  # below the leading one, high first
MAX_PAIRS = 128
FINAL_HARD_EXPONENT = (P**4 - P**2 + 1) // R_ORDER
B3_G2 = fd.f2_mul_fp(B_G2, 3)

# SPARSE LINES
# A line is (c0, c2, c3) for c0 + c2 w^2 + c3 w^3 in Fp12 over w (w^6 = 1 + i). In the
# Fp6[w] view with v = w^2 these are the coefficients of 1 and v in the even half and of
# v in the odd half.


def line_to_f12(line):
    c0, c2, c3 = line
    return [c0, fd.F2_ZERO, c2, c3, fd.F2_ZERO, fd.F2_ZERO]


def f12_mul_line(f, line):
    # f12_mul skips zero coefficients, so this costs 18 Fp2 products.
    return fd.f12_mul(f, line_to_f12(line))

# MILLER STEPS, T HOMOGENEOUS PROJECTIVE ON THE TWIST
# T = (X : Y : Z) stands for (X/Z, Y/Z) on E2. Each line is the affine tangent or chord
# through the untwisted T, evaluated at P and multiplied by w^3 and by the denominator of
# its slope (2YZ for the tangent, X - x_Q Z for the chord). Both factors lie in proper
# subfields, so the final exponentiation removes them.


def double_step(t, p_point):
    x, y, z = t
    p_x, p_y = p_point
    xx = fd.f2_sqr(x)
    yy = fd.f2_sqr(y)
    zz = fd.f2_sqr(z)
    yz2 = fd.f2_add(fd.f2_mul(y, z), fd.f2_mul(y, z))  # 2YZ
    e = fd.f2_mul(B3_G2, zz)  # 3b'Z^2
    f = fd.f2_mul_fp(e, 3)  # 9b'Z^2
    xx3 = fd.f2_mul_fp(xx, 3)

    line = (fd.f2_sub(yy, e), fd.f2_neg(fd.f2_mul_fp(xx3, p_x)), fd.f2_mul_fp(yz2, p_y))

    # X3 = 2XY(Y^2 - 9b'Z^2), Y3 = (Y^2 + 9b'Z^2)^2 - 108 b'^2 Z^4, Z3 = 8 Y^3 Z
    x3 = fd.f2_mul(fd.f2_mul_fp(fd.f2_mul(x, y), 2), fd.f2_sub(yy, f))
    y3 = fd.f2_sub(fd.f2_sqr(fd.f2_add(yy, f)), fd.f2_mul_fp(fd.f2_sqr(e), 12))
    z3 = fd.f2_mul_fp(fd.f2_mul(yy, yz2), 4)
    return (x3, y3, z3), line


def add_step(t, q_point, p_point):
    x, y, z = t
    q_x, q_y = q_point
    p_x, p_y = p_point
    theta = fd.f2_sub(y, fd.f2_mul(q_y, z))  # Y - y_Q Z
    lam = fd.f2_sub(x, fd.f2_mul(q_x, z))  # X - x_Q Z

    line = (fd.f2_sub(fd.f2_mul(theta, q_x), fd.f2_mul(lam, q_y)),
            fd.f2_neg(fd.f2_mul_fp(theta, p_x)),
            fd.f2_mul_fp(lam, p_y))

    lam2 = fd.f2_sqr(lam)
    lam3 = fd.f2_mul(lam2, lam)
    g = fd.f2_mul(x, lam2)
    h = fd.f2_sub(fd.f2_add(lam3, fd.f2_mul(z, fd.f2_sqr(theta))), fd.f2_add(g, g))
    x3 = fd.f2_mul(lam, h)
    y3 = fd.f2_sub(fd.f2_mul(theta, fd.f2_sub(g, h)), fd.f2_mul(lam3, y))
    z3 = fd.f2_mul(z, lam3)
    return (x3, y3, z3), line


def projective_to_affine(t):
    x, y, z = t
    if fd.f2_is_zero(z):
        return None
    z_inv = fd.f2_inv(z)
    return (fd.f2_mul(x, z_inv), fd.f2_mul(y, z_inv))

# MULTI-PAIRING


def miller_loop(pairs, trace=None):
    """f of the shared Miller loop over (P in G1, Q in G2) pairs, conjugated because x < 0.

    The loop is bit-major: one Fp12 squaring per bit of |x| below the leading one, then a
    doubling line for every pair and, on a set bit, an addition line for every pair. Pairs
    with P or Q at infinity contribute one. A trace list, when given, receives one row per
    bit (bit position, bit, f after the bit, T of every active pair).
    """
    assert len(pairs) <= MAX_PAIRS
    active = [(p_point, q_point) for p_point, q_point in pairs if p_point is not None and q_point is not None]
    points = [(q_point[0], q_point[1], fd.F2_ONE) for _, q_point in active]
    f = fd.f12_one()
    for position, bit in zip(range(len(MILLER_BITS) - 1, -1, -1), MILLER_BITS):
        f = fd.f12_sqr(f)
        for k, (p_point, _) in enumerate(active):
            points[k], line = double_step(points[k], p_point)
            f = f12_mul_line(f, line)
        if bit:
            for k, (p_point, q_point) in enumerate(active):
                points[k], line = add_step(points[k], q_point, p_point)
                f = f12_mul_line(f, line)
        if trace is not None:
            trace.append((position, bit, f, list(points)))
    return fd.f12_conj(f)


def final_exponentiation_easy(f):
    """f^((p^6 - 1)(p^2 + 1)), which lands in the cyclotomic subgroup."""
    f = fd.f12_mul(fd.f12_conj(f), fd.f12_inv(f))
    return fd.f12_mul(fd.f12_frobenius(f, 2), f)


def final_exponentiation_hard(f):
    return fd.f12_pow(f, FINAL_HARD_EXPONENT)


def cyclotomic_pow_x(f):
    """f^x for f in the cyclotomic subgroup, where the conjugate is the inverse."""
    return fd.f12_conj(fd.f12_pow(f, ABS_X))


def final_exponentiation_hard_cubed(f):
    """f^(3 (p^4 - p^2 + 1) / r) by the chain (x - 1)^2 (x + p)(x^2 + p^2 - 1) + 3.

    The cube is one for exactly the same inputs as the exact hard part, because 3 is prime
    to r.
    """
    inverse = fd.f12_conj
    t0 = fd.f12_mul(cyclotomic_pow_x(f), inverse(f))  # f^(x - 1)
    t0 = fd.f12_mul(cyclotomic_pow_x(t0), inverse(t0))  # f^((x - 1)^2)
    t1 = fd.f12_mul(cyclotomic_pow_x(t0), fd.f12_frobenius(t0))  # ^(x + p)
    t2 = fd.f12_mul(cyclotomic_pow_x(cyclotomic_pow_x(t1)), fd.f12_frobenius(t1, 2))
    t2 = fd.f12_mul(t2, inverse(t1))  # ^(x^2 + p^2 - 1)
    return fd.f12_mul(t2, fd.f12_mul(fd.f12_sqr(f), f))


def final_exponentiation(f):
    return final_exponentiation_hard(final_exponentiation_easy(f))


def pairing(p_point, q_point):
    return final_exponentiation(miller_loop([(p_point, q_point)]))


def multi_pairing(pairs):
    return final_exponentiation(miller_loop(pairs))


def multi_pairing_is_one(pairs):
    return fd.f12_is_one(multi_pairing(pairs))


def normalized(f):
    """f^(p^6 - 1), free of every line scaling that lies in Fp6, for comparisons of f
    between implementations whose line formulas differ."""
    return fd.f12_mul(fd.f12_conj(f), fd.f12_inv(f))

# AFFINE REFERENCE LOOP
# Lines with affine slopes and no denominators, one pair at a time, as a cross-check of the
# projective steps.


def _affine_line(slope, t_point, p_point):
    t_x, t_y = t_point
    p_x, p_y = p_point
    return (fd.f2_sub(fd.f2_mul(slope, t_x), t_y), fd.f2_neg(fd.f2_mul_fp(slope, p_x)), (p_y, 0))


def miller_loop_affine(pairs):
    f = fd.f12_one()
    for p_point, q_point in pairs:
        if p_point is None or q_point is None:
            continue
        t_point = q_point
        for bit in MILLER_BITS:
            f = fd.f12_sqr(f)
            slope = fd.f2_div(fd.f2_mul_fp(fd.f2_sqr(t_point[0]), 3), fd.f2_add(t_point[1], t_point[1]))
            f = f12_mul_line(f, _affine_line(slope, t_point, p_point))
            t_point = E2.double(t_point)
            if bit:
                slope = fd.f2_div(fd.f2_sub(q_point[1], t_point[1]), fd.f2_sub(q_point[0], t_point[0]))
                f = f12_mul_line(f, _affine_line(slope, t_point, p_point))
                t_point = E2.add(t_point, q_point)
    return fd.f12_conj(f)

# VERIFICATION

NEG_G1 = G1.neg(G1_GEN)


def verify_pairs(key_message_points, signature):
    """e(-g1, sig) * prod e(pk_i, H_i) == 1, with the signature pair first as in the pair store."""
    return multi_pairing_is_one([(NEG_G1, signature)] + list(key_message_points))

# CLI


def _f12_words(f):
    return " ".join(f"{c[0]:096x} {c[1]:096x}" for c in f)


def main(argv=None):
    from .corners import random_e2_point
    from .curve import g2_clear_cofactor

    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.pairing")
    parser.add_argument("--pairs", type=int, default=1, help="number of random pairs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mont", action="store_true", help="print Montgomery form")
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)
    show = fd.to_mont if args.mont else (lambda value: value)
    pairs = []
    for _ in range(args.pairs):
        p_point = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
        q_point = g2_clear_cofactor(random_e2_point(rng))
        pairs.append((p_point, q_point))
        print(f"p {show(p_point[0]):096x} {show(p_point[1]):096x}")
        print(f"q {show(q_point[0][0]):096x} {show(q_point[0][1]):096x} "
              f"{show(q_point[1][0]):096x} {show(q_point[1][1]):096x}")
    trace = []
    f = miller_loop(pairs, trace)
    shown = lambda value: [(show(c[0]), show(c[1])) for c in value]
    for position, bit, f_bit, _ in trace:
        print(f"bit {position:2d} {bit} {_f12_words(shown(f_bit))}")
    easy = final_exponentiation_easy(f)
    final = final_exponentiation_hard(easy)
    print(f"miller {_f12_words(shown(f))}")
    print(f"easy {_f12_words(shown(easy))}")
    print(f"final {_f12_words(shown(final))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
