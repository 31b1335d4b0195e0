import argparse
import sys
from dataclasses import dataclass

from . import consts_g1
from . import field as fd
from .curve import E2, Curve, QuadraticField
from .field import P

Q = P * P

# TABLE INDICES (loaded part)
C_SWU_A = 64
C_SWU_B = 66
C_SWU_Z = 68
C_ISO_XNUM = 70
C_ISO_XDEN = 78
C_ISO_YNUM = 82
C_ISO_YDEN = 90
C_SQRT_C = 96
C_SQRT_C6 = C_SQRT_C
C_SQRT_C7 = C_SQRT_C + 2
CONST_LOADED_BASE = 64
G2_PART_END = 128
NUM_CONSTS = 192
CONST_G2_FIRST = 64
CONST_G2_LAST = 99
CONST_G1_FIRST = consts_g1.CONST_G1_FIRST
CONST_G1_LAST = consts_g1.CONST_G1_LAST

# SQRT_RATIO INTEGER CONSTANTS FOR q = p^2

def _two_adicity(n):
    count = 0
    while n % 2 == 0:
        n //= 2
        count += 1
    return count


SQRT_C1 = _two_adicity(Q - 1)
SQRT_C2 = (Q - 1) >> SQRT_C1
SQRT_C3 = (SQRT_C2 - 1) // 2
SQRT_C4 = (1 << SQRT_C1) - 1
SQRT_C5 = 1 << (SQRT_C1 - 1)


@dataclass
class LoadedConstants:
    a: tuple
    b: tuple
    z: tuple
    xnum: list  # k_(1,0..3), low degree first
    xden: list  # k_(2,0..1), x^2 implied
    ynum: list  # k_(3,0..3)
    yden: list  # k_(4,0..2), x^3 implied
    c6: tuple = None
    c7: tuple = None
    kernel_x: tuple = None

    def __post_init__(self):
        if self.c6 is None:
            self.c6 = fd.f2_pow(self.z, SQRT_C2)
        if self.c7 is None:
            self.c7 = fd.f2_pow(self.z, (SQRT_C2 + 1) // 2)
        self.curve = Curve("E2'", QuadraticField, self.a, self.b)

    def fp2_entries(self):
        """(first index, name, Fp2 value) for every loaded Fp2 constant."""
        rows = [(C_SWU_A, "A'", self.a), (C_SWU_B, "B'", self.b), (C_SWU_Z, "Z", self.z)]
        rows += [(C_ISO_XNUM + 2 * k, f"k_(1,{k})", c) for k, c in enumerate(self.xnum)]
        rows += [(C_ISO_XDEN + 2 * k, f"k_(2,{k})", c) for k, c in enumerate(self.xden)]
        rows += [(C_ISO_YNUM + 2 * k, f"k_(3,{k})", c) for k, c in enumerate(self.ynum)]
        rows += [(C_ISO_YDEN + 2 * k, f"k_(4,{k})", c) for k, c in enumerate(self.yden)]
        rows += [(C_SQRT_C6, "sqrt_ratio c6", self.c6), (C_SQRT_C7, "sqrt_ratio c7", self.c7)]
        return rows

    def entries(self, montgomery=True):
        """Index to 384-bit value for indices 64..127; unused entries are zero."""
        table = {index: 0 for index in range(CONST_LOADED_BASE, G2_PART_END)}
        for index, _, value in self.fp2_entries():
            for half in range(2):
                word = value[half]
                table[index + half] = fd.to_mont(word) if montgomery else word
        return table

    @classmethod
    def from_entries(cls, table, montgomery=True):
        def get(index):
            word0 = table.get(index, 0)
            word1 = table.get(index + 1, 0)
            if montgomery:
                return (fd.from_mont(word0), fd.from_mont(word1))
            return (word0 % P, word1 % P)

        return cls(
            a=get(C_SWU_A),
            b=get(C_SWU_B),
            z=get(C_SWU_Z),
            xnum=[get(C_ISO_XNUM + 2 * k) for k in range(4)],
            xden=[get(C_ISO_XDEN + 2 * k) for k in range(2)],
            ynum=[get(C_ISO_YNUM + 2 * k) for k in range(4)],
            yden=[get(C_ISO_YDEN + 2 * k) for k in range(3)],
            c6=get(C_SQRT_C6),
            c7=get(C_SQRT_C7),
        )

    # ISOGENY EVALUATION

    def iso_map(self, point):
        """E2' to E2. The kernel maps to infinity."""
        if point is None:
            return None
        x, y = point
        x_num = poly_eval(self.xnum, x)
        x_den = poly_eval(self.xden + [fd.F2_ONE], x)
        y_num = poly_eval(self.ynum, x)
        y_den = poly_eval(self.yden + [fd.F2_ONE], x)
        if fd.f2_is_zero(x_den) or fd.f2_is_zero(y_den):
            return None
        return (fd.f2_div(x_num, x_den), fd.f2_mul(y, fd.f2_div(y_num, y_den)))

# POLYNOMIALS OVER FP2 (coefficient lists, low degree first)

def poly_eval(coefficients, x):
    acc = fd.F2_ZERO
    for c in reversed(coefficients):
        acc = fd.f2_add(fd.f2_mul(acc, x), c)
    return acc


def _poly_mulmod(a, b, modulus):
    """a b mod a monic modulus, all as coefficient lists."""
    product = [fd.F2_ZERO] * (len(a) + len(b) - 1)
    for i, ai in enumerate(a):
        for j, bj in enumerate(b):
            product[i + j] = fd.f2_add(product[i + j], fd.f2_mul(ai, bj))
    degree = len(modulus) - 1
    for k in range(len(product) - 1, degree - 1, -1):
        lead = product[k]
        if fd.f2_is_zero(lead):
            continue
        for j in range(degree + 1):
            product[k - degree + j] = fd.f2_sub(product[k - degree + j], fd.f2_mul(lead, modulus[j]))
    return product[:degree]


def _poly_trim(a):
    a = list(a)
    while a and fd.f2_is_zero(a[-1]):
        a.pop()
    return a


def _poly_mod(a, b):
    a = _poly_trim(a)
    b = _poly_trim(b)
    lead_inv = fd.f2_inv(b[-1])
    while len(a) >= len(b):
        factor = fd.f2_mul(a[-1], lead_inv)
        shift = len(a) - len(b)
        for j, bj in enumerate(b):
            a[shift + j] = fd.f2_sub(a[shift + j], fd.f2_mul(factor, bj))
        a = _poly_trim(a)
    return a


def _poly_gcd_degree(a, b):
    a = _poly_trim(a)
    b = _poly_trim(b)
    while b:
        a, b = b, _poly_mod(a, b)
    return len(a) - 1


def cubic_has_root(coefficients):
    """True when the monic cubic x^3 + c2 x^2 + c1 x + c0 has a root in Fp2.

    The roots in Fp2 are the common roots with x^q - x, so the test is gcd(x^q - x, f) != 1.
    """
    modulus = list(coefficients) + [fd.F2_ONE]
    result = [fd.F2_ONE, fd.F2_ZERO, fd.F2_ZERO]
    base = [fd.F2_ZERO, fd.F2_ONE, fd.F2_ZERO]
    for bit in bin(Q)[2:]:
        result = _poly_mulmod(result, result, modulus)
        if bit == "1":
            result = _poly_mulmod(result, base, modulus)
    difference = fd.f2_sub(result[1], fd.F2_ONE)
    x_q_minus_x = [result[0], difference, result[2]]
    if not _poly_trim(x_q_minus_x):
        return True
    return _poly_gcd_degree(modulus, x_q_minus_x) > 0


# CUBE ROOTS IN FP2

def f2_cube_root(a):
    """A cube root of a, or None. q - 1 = 9 t with t prime to 3."""
    if fd.f2_is_zero(a):
        return fd.F2_ZERO
    if fd.f2_pow(a, (Q - 1) // 3) != fd.F2_ONE:
        return None
    t = Q - 1
    while t % 3 == 0:
        t //= 3
    guess = fd.f2_pow(a, pow(3, -1, t))
    non_cube = (2, 1)
    while fd.f2_pow(non_cube, (Q - 1) // 3) == fd.F2_ONE:
        non_cube = (non_cube[0] + 1, non_cube[1])
    generator = fd.f2_pow(non_cube, t)
    for _ in range((Q - 1) // t):
        if fd.f2_mul(fd.f2_sqr(guess), guess) == a:
            return guess
        guess = fd.f2_mul(guess, generator)
    return None

# VELU

@dataclass
class Isogeny3:
    a: tuple
    b: tuple
    xnum: list
    xden: list
    ynum: list
    yden: list


def velu3(a, b, kernel_x):
    """Normalized 3-isogeny of y^2 = x^3 + a x + b with kernel x-coordinate kernel_x."""
    xq = kernel_x
    xq2 = fd.f2_sqr(xq)
    xq3 = fd.f2_mul(xq2, xq)
    v = fd.f2_mul_fp(fd.f2_add(fd.f2_mul_fp(xq2, 3), a), 2)
    u = fd.f2_mul_fp(fd.f2_add(fd.f2_add(xq3, fd.f2_mul(a, xq)), b), 4)
    w = fd.f2_add(u, fd.f2_mul(xq, v))
    image_a = fd.f2_sub(a, fd.f2_mul_fp(v, 5))
    image_b = fd.f2_sub(b, fd.f2_mul_fp(w, 7))
    xnum = [
        fd.f2_sub(u, fd.f2_mul(v, xq)),
        fd.f2_add(xq2, v),
        fd.f2_mul_fp(xq, -2),
        fd.F2_ONE,
    ]
    xden = [xq2, fd.f2_mul_fp(xq, -2)]
    ynum = [
        fd.f2_sub(fd.f2_mul(v, xq), fd.f2_add(xq3, fd.f2_mul_fp(u, 2))),
        fd.f2_sub(fd.f2_mul_fp(xq2, 3), v),
        fd.f2_mul_fp(xq, -3),
        fd.F2_ONE,
    ]
    yden = [fd.f2_neg(xq3), fd.f2_mul_fp(xq2, 3), fd.f2_mul_fp(xq, -3)]
    return Isogeny3(image_a, image_b, xnum, xden, ynum, yden)


def _canonical_key(value):
    return (value[1], value[0])


def derive_isogenous_curve():
    """E2' = E2 / K for the order-3 kernel K whose image curve has the smallest A'.

    The 3-division polynomial of E2 is 3x^4 + 12 b x. The root x = 0 gives an image with
    A' = 0, so the kernel is taken from the cube roots of -4b.
    """
    root = f2_cube_root(fd.f2_neg(fd.f2_mul_fp(E2.b, 4)))
    assert root is not None, "-4b has no cube root in Fp2"
    zeta = pow(2, (P - 1) // 3, P)
    options = []
    for k in range(3):
        kernel_x = fd.f2_mul_fp(root, pow(zeta, k, P))
        image = velu3(E2.a, E2.b, kernel_x)
        options.append((_canonical_key(image.a), kernel_x, image))
    options.sort(key=lambda item: item[0])
    _, kernel_x, forward = options[0]
    return kernel_x, forward


def derive_dual(kernel_x, forward):
    """The 3-isogeny E2' -> E2, by Velu on E2' followed by an isomorphism onto E2."""
    # Kernel of the dual: the image of the 3-torsion point (0, sqrt(b)) of E2.
    dual_kernel_x = fd.f2_div(poly_eval(forward.xnum, fd.F2_ZERO), poly_eval(forward.xden + [fd.F2_ONE], fd.F2_ZERO))
    image = velu3(forward.a, forward.b, dual_kernel_x)
    assert fd.f2_is_zero(image.a), "dual image is not a j = 0 curve"

    # (x, y) -> (mu^2 x, mu^3 y) maps y^2 = x^3 + B'' onto y^2 = x^3 + mu^6 B''. Both
    # mu = 1/3 and mu = -1/3 give a valid map. We take -1/3, which makes the map the
    # negative of the dual (its composite with the forward isogeny is [-3]) and matches the
    # sign convention of the hash-to-curve suite's published isogeny.
    ratio = fd.f2_div(E2.b, image.b)
    mu = None
    for candidate in (-pow(3, -1, P) % P, pow(3, -1, P)):
        if fd.f2_pow((candidate, 0), 6) == ratio:
            mu = (candidate, 0)
            break
    if mu is None:
        square = f2_cube_root(ratio)
        mu = fd.f2_sqrt(square) if square is not None else None
        assert mu is not None and fd.f2_pow(mu, 6) == ratio, "no isomorphism onto E2"
    mu2 = fd.f2_sqr(mu)
    mu3 = fd.f2_mul(mu2, mu)
    xnum = [fd.f2_mul(c, mu2) for c in image.xnum]
    ynum = [fd.f2_mul(c, mu3) for c in image.ynum]
    return dual_kernel_x, xnum, image.xden, ynum, image.yden

# Z SELECTION

def z_candidates(limit=16):
    """Candidates i + k and -(i + k) for k = 0, 1, 2 ..., the search order of the
    hash-to-curve specification's Z selection for an extension field."""
    ordered = []
    for k in range(limit):
        ordered.append((k, 1))
        ordered.append((-k, -1))
    return ordered


def z_conditions(a, b, z):
    """The four conditions of the simplified SWU map on Z, as a dict of booleans."""
    g_at = fd.f2_div(b, fd.f2_mul(z, a))
    g_value = fd.f2_add(fd.f2_mul(fd.f2_add(fd.f2_sqr(g_at), a), g_at), b)
    return {
        "non_square": not fd.f2_is_square(z),
        "not_minus_one": z != fd.f2(-1, 0),
        "g_minus_z_irreducible": not cubic_has_root([fd.f2_sub(b, z), a, fd.F2_ZERO]),
        "g_b_over_za_square": fd.f2_is_square(g_value),
    }


def select_z(a, b):
    for c0, c1 in z_candidates():
        z = fd.f2(c0, c1)
        if all(z_conditions(a, b, z).values()):
            return z
    raise RuntimeError("no Z found among small candidates")

# DERIVED TABLE

_CACHE = {}


def derive():
    if "table" in _CACHE:
        return _CACHE["table"]
    kernel_x, forward = derive_isogenous_curve()
    dual_kernel_x, xnum, xden, ynum, yden = derive_dual(kernel_x, forward)
    z = select_z(forward.a, forward.b)
    table = LoadedConstants(
        a=forward.a, b=forward.b, z=z, xnum=xnum, xden=xden, ynum=ynum, yden=yden,
        kernel_x=dual_kernel_x,
    )
    _CACHE["table"] = table
    return table


def loaded_entries(table=None, g1_table=None, montgomery=True):
    """Index to 384-bit value for the whole loaded part 64..191: the G2 part at 64..99, the G1
    part at 128..184 and zero elsewhere."""
    table = table or derive()
    g1_table = g1_table or consts_g1.derive()
    entries = {index: 0 for index in range(CONST_LOADED_BASE, NUM_CONSTS)}
    entries.update(table.entries(montgomery))
    entries.update(g1_table.entries(montgomery))
    return entries

# FIXED PART, FOR CROSS-CHECKS OF THE CONSTANT ROM


def fixed_entries():
    """(index, name, value as stored) of the fixed entries 0..21 that the model can state."""
    from .curve import BETA, G1_GEN, PSI_X, PSI_Y

    mont = fd.to_mont
    r2 = fd.MONT_R * fd.MONT_R % P
    rows = [
        (0, "C_ZERO", 0),
        (1, "C_MONT_ONE", mont(1)),
        (2, "C_R2 (raw)", r2),
        (3, "C_R2_2P256 (raw)", (1 << 256) * r2 % P),
        (4, "C_RAW_ONE (raw)", 1),
        (5, "C_B_G1", mont(4)),
        (6, "C_B3_G1", mont(12)),
        (8, "C_B_G2.c0", mont(4)),
        (9, "C_B_G2.c1", mont(4)),
        (10, "C_B3_G2.c0", mont(12)),
        (11, "C_B3_G2.c1", mont(12)),
        (12, "C_PSI_X.c0", mont(PSI_X[0])),
        (13, "C_PSI_X.c1", mont(PSI_X[1])),
        (14, "C_PSI_Y.c0", mont(PSI_Y[0])),
        (15, "C_PSI_Y.c1", mont(PSI_Y[1])),
        (16, "C_PSI2_X", mont(fd.f2_norm(PSI_X))),
        (17, "C_PSI2_Y", mont(fd.f2_norm(PSI_Y))),
        (18, "C_BETA", mont(BETA)),
        (20, "C_G1_X", mont(G1_GEN[0])),
        (21, "C_G1_Y", mont(G1_GEN[1])),
    ]
    return rows

# CLI

def format_fp2_small(value):
    def signed(word):
        return word - P if word > P // 2 else word

    return f"{signed(value[0])} + {signed(value[1])}*i"


def table_header(montgomery=True):
    form = "Montgomery-form" if montgomery else "canonical"
    option = "" if montgomery else " --raw"
    return f"generated by python3 -m hbv_model.consts --hex{option} in dv/model; index (decimal) and {form} value (hex)"


def write_table(stream, table, montgomery=True, g1_table=None):
    stream.write(f"// {table_header(montgomery)}\n")
    for index, value in sorted(loaded_entries(table, g1_table, montgomery).items()):
        stream.write(f"{index} {value:096x}\n")


def write_table_file(path, table, montgomery=True, g1_table=None):
    with open(path, "w") as stream:
        write_table(stream, table, montgomery, g1_table)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.consts")
    parser.add_argument("--hex", action="store_true", help="print the loaded table, one 'index value' line per entry")
    parser.add_argument("--raw", action="store_true", help="canonical values instead of Montgomery form")
    parser.add_argument("--out", help="write the table to this file instead of standard output")
    parser.add_argument("--list", action="store_true", help="print the named constants")
    parser.add_argument("--fixed", action="store_true", help="print the fixed entries the model can state")
    args = parser.parse_args(argv)
    table = derive()
    if args.list:
        for index, name, value in table.fp2_entries():
            print(f"{index:3d} {name:14s} {format_fp2_small(value)}")
        print(f"sqrt_ratio c1={SQRT_C1} c4={SQRT_C4} c5={SQRT_C5} c3=(q-9)/16 c2=(q-1)/8")
        for index, name, value in consts_g1.derive().named_entries():
            small = consts_g1.signed(value)
            shown = small if abs(small) < 1 << 32 else f"{value:#x}"
            print(f"{index:3d} {name:14s} {shown}")
    if args.fixed:
        for index, name, value in fixed_entries():
            print(f"{index} {value:096x} // {name}")
    if args.out:
        write_table_file(args.out, table, not args.raw)
    elif args.hex:
        write_table(sys.stdout, table, not args.raw)
    return 0


if __name__ == "__main__":
    sys.exit(main())
