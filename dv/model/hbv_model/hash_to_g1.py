import argparse
import random
import sys

from . import consts_g1 as cg
from . import field as fd
from .curve import G1
from .field import P, X_PARAM
from .hash_to_curve import expand_message_xmd

UNIFORM_BYTES = 128  # two field elements of L = 64 bytes
H_EFF = 1 - X_PARAM
HALF_MASK = (1 << 256) - 1

# HASH_TO_FIELD (m = 1, count = 2, L = 64)

def load_buffer_words(uniform):
    """The four 256-bit load-buffer words, slots 2k and 2k + 1 from the k-th 64-byte chunk."""
    return [int.from_bytes(uniform[32 * k:32 * (k + 1)], "big") for k in range(4)]


def field_elements_from_words(words):
    return tuple((words[2 * k] << 256 | words[2 * k + 1]) % P for k in range(2))


def hash_to_field_g1(msg, dst):
    return field_elements_from_words(load_buffer_words(expand_message_xmd(msg, dst, UNIFORM_BYTES)))


def words_for_u(u):
    """Load-buffer words that reduce to exactly u for one map input."""
    return [u >> 256, u & HALF_MASK]

# SQRT_RATIO FOR p = 3 MOD 4

def sqrt_ratio_g1(u, v, table, steps=None):
    """(True, sqrt(u/v)) when u/v is a square, else (False, sqrt(Z u/v))."""
    note = steps.append if steps is not None else (lambda row: None)
    tv1 = v * v % P
    note(("s1", "tv1", tv1))
    tv2 = u * v % P
    note(("s2", "tv2", tv2))
    tv1 = tv1 * tv2 % P
    note(("s3", "tv1", tv1))
    y1 = pow(tv1, cg.SQRT_EXPONENT, P)
    note(("s4", "y1", y1))
    y1 = y1 * tv2 % P
    note(("s5", "y1", y1))
    y2 = y1 * table.c2 % P
    note(("s6", "y2", y2))
    tv3 = y1 * y1 % P
    note(("s7", "tv3", tv3))
    tv3 = tv3 * v % P
    note(("s8", "tv3", tv3))
    is_qr = tv3 == u % P
    y = y1 if is_qr else y2
    note(("s10", "y", y))
    return is_qr, y

# SIMPLIFIED SWU ONTO E1'

def map_to_curve_g1(u, table, trace=None):
    """Straight-line simplified SWU. Returns an affine point of E1'.

    A trace dict, when given, receives the flags, the fraction x = x_num / x_den, y, and the
    value after every numbered step under "steps" (sqrt_ratio's own steps as s1 to s10).
    """
    a, b, z = table.a, table.b, table.z
    u %= P
    steps = []
    note = steps.append

    tv1 = u * u % P
    note(("1", "tv1", tv1))
    tv1 = z * tv1 % P
    note(("2", "tv1", tv1))
    tv2 = tv1 * tv1 % P
    note(("3", "tv2", tv2))
    tv2 = (tv2 + tv1) % P
    note(("4", "tv2", tv2))
    tv3 = (tv2 + 1) % P
    note(("5", "tv3", tv3))
    tv3 = b * tv3 % P
    note(("6", "tv3", tv3))
    exceptional = tv2 == 0
    tv4 = z if exceptional else -tv2 % P
    note(("7", "tv4", tv4))
    tv4 = a * tv4 % P
    note(("8", "tv4", tv4))
    tv2 = tv3 * tv3 % P
    note(("9", "tv2", tv2))
    tv6 = tv4 * tv4 % P
    note(("10", "tv6", tv6))
    tv5 = a * tv6 % P
    note(("11", "tv5", tv5))
    tv2 = (tv2 + tv5) % P
    note(("12", "tv2", tv2))
    tv2 = tv2 * tv3 % P
    note(("13", "tv2", tv2))
    tv6 = tv6 * tv4 % P
    note(("14", "tv6", tv6))
    tv5 = b * tv6 % P
    note(("15", "tv5", tv5))
    tv2 = (tv2 + tv5) % P
    note(("16", "tv2", tv2))
    x = tv1 * tv3 % P
    note(("17", "x", x))
    is_gx1_square, y1 = sqrt_ratio_g1(tv2, tv6, table, steps)
    note(("18", "y1", y1))
    y = tv1 * u % P
    note(("19", "y", y))
    y = y * y1 % P
    note(("20", "y", y))
    x = tv3 if is_gx1_square else x
    note(("21", "x", x))
    y = y1 if is_gx1_square else y
    note(("22", "y", y))
    e1 = fd.fp_sgn0(u) == fd.fp_sgn0(y)
    y = y if e1 else -y % P
    note(("24", "y", y))
    if trace is not None:
        trace.update(exceptional=exceptional, gx1_square=is_gx1_square, x_num=x, x_den=tv4, y=y, steps=steps)
    return (x * pow(tv4, -1, P) % P, y)


def map_to_curve_g1_reference(u, table):
    """The map as defined, with inversions and a plain square root, for cross-checks."""
    a, b, z = table.a, table.b, table.z
    curve = table.curve
    zu2 = z * u * u % P
    tv = (zu2 * zu2 + zu2) % P
    if tv == 0:
        x1 = b * pow(z * a, -1, P) % P
    else:
        x1 = -b * pow(a, -1, P) * (1 + pow(tv, -1, P)) % P
    x2 = zu2 * x1 % P
    if fd.fp_is_square(curve.rhs(x1)):
        x, y = x1, fd.fp_sqrt(curve.rhs(x1))
    else:
        x, y = x2, fd.fp_sqrt(curve.rhs(x2))
    if fd.fp_sgn0(u % P) != fd.fp_sgn0(y):
        y = -y % P
    return (x, y)

# ISOGENY, SUM AND COFACTOR

def iso_map_g1(point, table):
    """E1' to E1. A kernel point and infinity map to None."""
    return table.iso_map(point)


def clear_cofactor_g1(point):
    """[h_eff]P with h_eff = 1 - x, as P + [|x|]P."""
    return G1.add(point, G1.mul(point, -X_PARAM))


def map_pair_g1(u0, u1, table=None):
    """Every intermediate point of the hash of (u0, u1), affine or None for infinity."""
    table = table or cg.derive()
    swu0 = map_to_curve_g1(u0, table)
    swu1 = map_to_curve_g1(u1, table)
    iso0 = iso_map_g1(swu0, table)
    iso1 = iso_map_g1(swu1, table)
    total = G1.add(iso0, iso1)
    return {"swu0": swu0, "swu1": swu1, "iso0": iso0, "iso1": iso1, "sum": total, "clear": clear_cofactor_g1(total)}


_HASH_CACHE = {}


def hash_to_g1(msg, dst, table=None):
    """The hash as an affine point of E1 in G1, or None for infinity."""
    table = table or cg.derive()
    key = (bytes(msg), bytes(dst), table.key())
    if key not in _HASH_CACHE:
        u0, u1 = hash_to_field_g1(msg, dst)
        _HASH_CACHE[key] = map_pair_g1(u0, u1, table)["clear"]
    return _HASH_CACHE[key]

# CORNER-CASE SOLVERS

def exceptional_u_values_g1(table=None):
    """Every u with tv2 = Z^2 u^4 + Z u^2 = 0: u = 0 and the roots of u^2 = -1/Z.

    -1 and Z are both non-squares in Fp, so -1/Z is a square and there are three values.
    """
    table = table or cg.derive()
    solutions = [0]
    root = fd.fp_sqrt(-pow(table.z, -1, P) % P)
    if root is not None:
        solutions += sorted({root, P - root})
    return solutions


def _quadratic_roots(linear, constant):
    """Roots in Fp of t^2 + linear t + constant."""
    root = fd.fp_sqrt(linear * linear - 4 * constant)
    if root is None:
        return []
    half = pow(2, -1, P)
    return sorted({(sign - linear) * half % P for sign in (root, -root)})


def kernel_u_values_g1(table=None):
    """(u, candidate, kernel x) for every u whose SWU image lies in the isogeny's kernel.

    With t = Z u^2, x1 = -B/A (1 + 1/(t^2 + t)) and x2 = t x1. Setting x1 to a kernel x0
    gives t^2 + t - 1/(k - 1) = 0, and x2 gives t^2 + (1 - k) t + (1 - k) = 0, with
    k = -A x0 / B. Then u = +-sqrt(t / Z) where that exists. Every kernel point is rational,
    so g(x0) is a square: when x1 = x0 the map takes x1, and when x2 = x0, g(x1) = g(x2) / t^3
    is not a square, so the map takes x2. Each row is checked by running the map.
    """
    table = table or cg.derive()
    a, b, z = table.a, table.b, table.z
    rows = []
    for kernel_x in table.kernel_x:
        k = -a * kernel_x * pow(b, -1, P) % P
        equations = {"x1": (1, -pow(k - 1, -1, P) % P), "x2": ((1 - k) % P, (1 - k) % P)}
        for candidate, (linear, constant) in equations.items():
            for t in _quadratic_roots(linear, constant):
                if t in (0, P - 1):
                    continue
                root = fd.fp_sqrt(t * pow(z, -1, P))
                if root is None:
                    continue
                for u in sorted({root, P - root}):
                    assert map_to_curve_g1(u, table)[0] == kernel_x
                    rows.append((u, candidate, kernel_x))
    for u in exceptional_u_values_g1(table):
        point = map_to_curve_g1(u, table)
        if point[0] in table.kernel_x:
            rows.append((u, "exceptional", point[0]))
    return rows


def opposite_u_pair_g1(seed=1, table=None):
    """(u0, -u0) for a random nonzero u0. SWU takes x from u^2 and the sign of y from sgn0(u),
    which differs between u0 and -u0, so the two images are opposite and the sum is infinity."""
    table = table or cg.derive()
    rng = random.Random(f"opposite {seed}")
    while True:
        u0 = rng.randrange(1, P)
        points = map_pair_g1(u0, P - u0, table)
        if points["iso0"] is not None:
            break
    assert points["iso1"] == G1.neg(points["iso0"]) and points["sum"] is None and points["clear"] is None
    return u0, P - u0

# CLI

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.hash_to_g1")
    parser.add_argument("u", help="u, hexadecimal")
    parser.add_argument("--mont", action="store_true", help="print Montgomery form")
    args = parser.parse_args(argv)
    table = cg.derive()
    u = int(args.u, 16) % P
    show = fd.to_mont if args.mont else (lambda value: value)
    trace = {}
    point = map_to_curve_g1(u, table, trace)
    for label, name, value in trace["steps"]:
        print(f"{label:>3s} {name:4s} {show(value):096x}")
    print(f"exceptional={int(trace['exceptional'])} gx1_square={int(trace['gx1_square'])}")
    for name, value in (("x", point[0]), ("y", point[1])):
        print(f"{name} {show(value):096x}")
    image = iso_map_g1(point, table)
    if image is None:
        print("image inf (kernel point)")
    else:
        for name, value in (("image x", image[0]), ("image y", image[1])):
            print(f"{name} {show(value):096x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
