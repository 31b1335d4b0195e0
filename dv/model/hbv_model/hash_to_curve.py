import argparse
import random
import sys

from . import consts as cs
from . import field as fd
from .curve import E2, g2_clear_cofactor
from .field import P
from .sha256 import block_count, sha256

# EXPAND_MESSAGE_XMD OVER SHA-256

HASH_BYTES = 32
BLOCK_BYTES = 64
FIELD_CHUNK = 64  # L for p of 381 bits and k = 128
UNIFORM_BYTES = 2 * 2 * FIELD_CHUNK


def dst_prime(dst):
    if not 1 <= len(dst) <= 255:
        raise ValueError("DST must be 1 to 255 bytes")
    return bytes(dst) + bytes([len(dst)])


def expand_message_xmd(msg, dst, length, hash_function=sha256):
    ell = -(-length // HASH_BYTES)
    if ell > 255 or length > 65535:
        raise ValueError("requested length too large")
    suffix = dst_prime(dst)
    msg_prime = bytes(BLOCK_BYTES) + bytes(msg) + length.to_bytes(2, "big") + b"\x00" + suffix
    b0 = hash_function(msg_prime)
    b_prev = hash_function(b0 + b"\x01" + suffix)
    output = bytearray(b_prev)
    for index in range(2, ell + 1):
        mixed = bytes(x ^ y for x, y in zip(b0, b_prev))
        b_prev = hash_function(mixed + bytes([index]) + suffix)
        output += b_prev
    return bytes(output[:length])


def xmd_block_count(msg_len, dst_len):
    """SHA-256 compressions of one 256-byte expansion, the zero-pad block included."""
    first = block_count(BLOCK_BYTES + msg_len + 2 + 1 + dst_len + 1)
    later = block_count(HASH_BYTES + 1 + dst_len + 1)
    return first + 8 * later

# HASH_TO_FIELD (m = 2, count = 2, L = 64)

def load_buffer_words(uniform):
    """The eight 256-bit load-buffer words, slot 2k and 2k+1 from the k-th 64-byte chunk."""
    return [int.from_bytes(uniform[32 * k:32 * (k + 1)], "big") for k in range(8)]


def field_elements_from_words(words):
    values = [(words[2 * k] << 256 | words[2 * k + 1]) % P for k in range(4)]
    return (values[0], values[1]), (values[2], values[3])


def hash_to_field(msg, dst):
    uniform = expand_message_xmd(msg, dst, UNIFORM_BYTES)
    return field_elements_from_words(load_buffer_words(uniform))


def words_for_u(u):
    """Load-buffer words that reduce to exactly u = (u0, u1) for one map input."""
    words = []
    for half in u:
        words += [half >> 256, half & ((1 << 256) - 1)]
    return words

# SQRT_RATIO, GENERIC FORM FOR q = p^2

def sqrt_ratio(u, v, table):
    """(True, sqrt(u/v)) when u/v is a square, else (False, sqrt(Z u/v))."""
    mul = fd.f2_mul
    tv1 = table.c6
    tv2 = fd.f2_pow(v, cs.SQRT_C4)
    tv3 = fd.f2_sqr(tv2)
    tv3 = mul(tv3, v)
    tv5 = mul(u, tv3)
    tv5 = fd.f2_pow(tv5, cs.SQRT_C3)
    tv5 = mul(tv5, tv2)
    tv2 = mul(tv5, v)
    tv3 = mul(tv5, u)
    tv4 = mul(tv3, tv2)
    tv5 = fd.f2_pow(tv4, cs.SQRT_C5)
    is_qr = tv5 == fd.F2_ONE
    tv2 = mul(tv3, table.c7)
    tv5 = mul(tv4, tv1)
    tv3 = tv3 if is_qr else tv2
    tv4 = tv4 if is_qr else tv5
    for index in range(cs.SQRT_C1, 1, -1):
        tv5 = fd.f2_pow(tv4, 1 << (index - 2))
        e1 = tv5 == fd.F2_ONE
        tv2 = mul(tv3, tv1)
        tv1 = fd.f2_sqr(tv1)
        tv5 = mul(tv4, tv1)
        tv3 = tv3 if e1 else tv2
        tv4 = tv4 if e1 else tv5
    return is_qr, tv3

# SIMPLIFIED SWU ONTO E2'

def map_to_curve_sswu(u, table, trace=None):
    """Straight-line simplified SWU. Returns an affine point of E2'.

    A trace dict, when given, receives the flags, the projective result and the value
    after every numbered step of the straight-line listing under "steps".
    """
    mul = fd.f2_mul
    a, b, z = table.a, table.b, table.z
    steps = []
    note = steps.append

    tv1 = fd.f2_sqr(u)
    note((1, "tv1", tv1))
    tv1 = mul(z, tv1)
    note((2, "tv1", tv1))
    tv2 = fd.f2_sqr(tv1)
    note((3, "tv2", tv2))
    tv2 = fd.f2_add(tv2, tv1)
    note((4, "tv2", tv2))
    tv3 = fd.f2_add(tv2, fd.F2_ONE)
    note((5, "tv3", tv3))
    tv3 = mul(b, tv3)
    note((6, "tv3", tv3))
    exceptional = fd.f2_is_zero(tv2)
    tv4 = z if exceptional else fd.f2_neg(tv2)
    note((7, "tv4", tv4))
    tv4 = mul(a, tv4)
    note((8, "tv4", tv4))
    tv2 = fd.f2_sqr(tv3)
    note((9, "tv2", tv2))
    tv6 = fd.f2_sqr(tv4)
    note((10, "tv6", tv6))
    tv5 = mul(a, tv6)
    note((11, "tv5", tv5))
    tv2 = fd.f2_add(tv2, tv5)
    note((12, "tv2", tv2))
    tv2 = mul(tv2, tv3)
    note((13, "tv2", tv2))
    tv6 = mul(tv6, tv4)
    note((14, "tv6", tv6))
    tv5 = mul(b, tv6)
    note((15, "tv5", tv5))
    tv2 = fd.f2_add(tv2, tv5)
    note((16, "tv2", tv2))
    x = mul(tv1, tv3)
    note((17, "x", x))
    is_gx1_square, y1 = sqrt_ratio(tv2, tv6, table)
    note((18, "y1", y1))
    y = mul(tv1, u)
    note((19, "y", y))
    y = mul(y, y1)
    note((20, "y", y))
    x = tv3 if is_gx1_square else x
    note((21, "x", x))
    y = y1 if is_gx1_square else y
    note((22, "y", y))
    e1 = fd.f2_sgn0(u) == fd.f2_sgn0(y)
    y = y if e1 else fd.f2_neg(y)
    note((24, "y", y))
    if trace is not None:
        trace.update(exceptional=exceptional, gx1_square=is_gx1_square, x_num=x, x_den=tv4, y=y, steps=steps)
    x = fd.f2_div(x, tv4)
    return (x, y)


def map_to_curve_reference(u, table):
    """The map as defined, with inversions and a plain square root, for cross-checks."""
    a, b, z = table.a, table.b, table.z
    curve = table.curve
    zu2 = fd.f2_mul(z, fd.f2_sqr(u))
    tv = fd.f2_add(fd.f2_sqr(zu2), zu2)
    minus_b_over_a = fd.f2_neg(fd.f2_div(b, a))
    if fd.f2_is_zero(tv):
        x1 = fd.f2_div(b, fd.f2_mul(z, a))
    else:
        x1 = fd.f2_mul(minus_b_over_a, fd.f2_add(fd.F2_ONE, fd.f2_inv(tv)))
    gx1 = curve.rhs(x1)
    x2 = fd.f2_mul(zu2, x1)
    gx2 = curve.rhs(x2)
    if fd.f2_is_square(gx1):
        x, y = x1, fd.f2_sqrt(gx1)
    else:
        x, y = x2, fd.f2_sqrt(gx2)
    if fd.f2_sgn0(u) != fd.f2_sgn0(y):
        y = fd.f2_neg(y)
    return (x, y)

# HASH TO G2

def map_pair_to_e2(u0, u1, table):
    """The map unit's result: both field elements mapped, carried to E2 and added."""
    q0 = table.iso_map(map_to_curve_sswu(u0, table))
    q1 = table.iso_map(map_to_curve_sswu(u1, table))
    return E2.add(q0, q1)


_HASH_CACHE = {}


def hash_to_g2(msg, dst, table=None):
    table = table or cs.derive()
    key = (bytes(msg), bytes(dst), _table_key(table))
    point = _HASH_CACHE.get(key)
    if point is None:
        u0, u1 = hash_to_field(msg, dst)
        point = g2_clear_cofactor(map_pair_to_e2(u0, u1, table))
        _HASH_CACHE[key] = point
    return point


def _table_key(table):
    return tuple(value for _, _, value in table.fp2_entries())


# CORNER-CASE SOLVERS

def exceptional_u_values(table=None):
    """Every u with tv2 = Z^2 u^4 + Z u^2 = 0, that is u = 0 and the roots of u^2 = -1/Z.

    With a non-square Z the second set is empty, because -1 is a square in Fp2.
    """
    table = table or cs.derive()
    solutions = [fd.F2_ZERO]
    root = fd.f2_sqrt(fd.f2_neg(fd.f2_inv(table.z)))
    if root is not None:
        solutions += [root, fd.f2_neg(root)]
    return solutions


def sgn0_mismatch_u_values(count, seed=1, table=None):
    """u values whose result differs if sgn0 is taken on Montgomery instead of canonical form.

    Each row is (u, u differs, y differs). The output flips when exactly one of them differs.
    """
    table = table or cs.derive()
    rng = random.Random(seed)
    rows = []
    while len(rows) < count:
        u = (rng.randrange(P), rng.randrange(P))
        if len(rows) % 4 == 3:
            u = (0, u[1])
        trace = {}
        map_to_curve_sswu(u, table, trace)
        y = trace["y"]
        u_differs = fd.f2_sgn0(u) != fd.f2_sgn0(fd.f2_to_mont(u))
        y_differs = fd.f2_sgn0(y) != fd.f2_sgn0(fd.f2_to_mont(y))
        if u_differs != y_differs:
            rows.append((u, u_differs, y_differs))
    return rows


def isogeny_kernel_x(table=None):
    """Roots in Fp2 of the isogeny's x denominator x^2 + k(2,1) x + k(2,0)."""
    table = table or cs.derive()
    k20, k21 = table.xden
    half = pow(2, -1, P)
    root = fd.f2_sqrt(fd.f2_sub(fd.f2_sqr(k21), fd.f2_mul_fp(k20, 4)))
    if root is None:
        return []
    return sorted({fd.f2_mul_fp(fd.f2_sub(sign, k21), half) for sign in (root, fd.f2_neg(root))})


def kernel_candidate_u_values(table=None):
    """(u, candidate) for every u whose SWU candidate x1 or x2 is a kernel x.

    With t = Z u^2, x1 = -B/A (1 + 1/(t^2 + t)) and x2 = t x1. Setting either to the kernel
    x gives a quadratic in t, and u = sqrt(t / Z) where that is a square.
    """
    table = table or cs.derive()
    a, b, z = table.a, table.b, table.z
    half = pow(2, -1, P)
    rows = []
    for kernel_x in isogeny_kernel_x(table):
        k = fd.f2_neg(fd.f2_div(fd.f2_mul(a, kernel_x), b))  # 1 + 1/tv for x1, (t^2+t+1)/(t+1) for x2
        one_minus_k = fd.f2_sub(fd.F2_ONE, k)
        equations = {
            "x1": (fd.F2_ONE, fd.f2_neg(fd.f2_inv(fd.f2_neg(one_minus_k)))),  # t^2 + t - 1/(k - 1)
            "x2": (one_minus_k, one_minus_k),  # t^2 + (1 - k) t + (1 - k)
        }
        for candidate, (linear, constant) in equations.items():
            root = fd.f2_sqrt(fd.f2_sub(fd.f2_sqr(linear), fd.f2_mul_fp(constant, 4)))
            if root is None:
                continue
            for sign in (root, fd.f2_neg(root)):
                t = fd.f2_mul_fp(fd.f2_sub(sign, linear), half)
                u = fd.f2_sqrt(fd.f2_div(t, z))
                if u is None:
                    continue
                for value in (u, fd.f2_neg(u)):
                    if (value, candidate) not in rows:
                        rows.append((value, candidate))
    return rows


# CLI


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.hash_to_curve")
    parser.add_argument("u", nargs=2, help="u as c0 c1, hexadecimal")
    parser.add_argument("--mont", action="store_true", help="print Montgomery form")
    args = parser.parse_args(argv)
    table = cs.derive()
    u = (int(args.u[0], 16) % P, int(args.u[1], 16) % P)
    show = fd.f2_to_mont if args.mont else (lambda value: value)
    trace = {}
    point = map_to_curve_sswu(u, table, trace)
    for step, name, value in trace["steps"]:
        shown = show(value)
        print(f"{step:2d} {name:4s} {shown[0]:096x} {shown[1]:096x}")
    print(f"exceptional={int(trace['exceptional'])} gx1_square={int(trace['gx1_square'])}")
    for name, value in (("x", point[0]), ("y", point[1])):
        shown = show(value)
        print(f"{name} {shown[0]:096x} {shown[1]:096x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
