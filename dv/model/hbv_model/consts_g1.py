import argparse
import sys
from dataclasses import dataclass, field

from . import field as fd
from .curve import G1, G1_GEN, Curve, PrimeField
from .field import P, X_PARAM

# TABLE INDICES (G1 part of the loaded table)
C_G1_SWU_A = 128
C_G1_SWU_B = 129
C_G1_SWU_Z = 130
C_G1_SQRT_C2 = 131
C_G1_ISO_XNUM = 132
C_G1_ISO_XDEN = 144
C_G1_ISO_YNUM = 154
C_G1_ISO_YDEN = 170
CONST_G1_FIRST = 128
CONST_G1_LAST = 184

XNUM_TERMS = 12
XDEN_TERMS = 10
YNUM_TERMS = 16
YDEN_TERMS = 15

ISOGENY_DEGREE = 11
ORDER_E1 = P - X_PARAM  # p + 1 - t with trace t = x + 1
SQRT_EXPONENT = (P - 3) // 4


@dataclass
class G1Constants:
    a: int
    b: int
    z: int
    xnum: list  # k_(1,0..11), low degree first
    xden: list  # k_(2,0..9), x^10 implied
    ynum: list  # k_(3,0..15)
    yden: list  # k_(4,0..14), x^15 implied
    c2: int = None
    kernel_x: list = field(default_factory=list)

    def __post_init__(self):
        if self.c2 is None:
            self.c2 = sqrt_minus_z(self.z)
        self.curve = Curve("E1'", PrimeField, self.a, self.b)

    def named_entries(self):
        """(index, name, canonical value) for every entry of the G1 part."""
        rows = [
            (C_G1_SWU_A, "A'", self.a),
            (C_G1_SWU_B, "B'", self.b),
            (C_G1_SWU_Z, "Z", self.z),
            (C_G1_SQRT_C2, "c2", self.c2),
        ]
        rows += [(C_G1_ISO_XNUM + k, f"k_(1,{k})", c) for k, c in enumerate(self.xnum)]
        rows += [(C_G1_ISO_XDEN + k, f"k_(2,{k})", c) for k, c in enumerate(self.xden)]
        rows += [(C_G1_ISO_YNUM + k, f"k_(3,{k})", c) for k, c in enumerate(self.ynum)]
        rows += [(C_G1_ISO_YDEN + k, f"k_(4,{k})", c) for k, c in enumerate(self.yden)]
        return rows

    def entries(self, montgomery=True):
        """Index to 384-bit value for indices 128..184."""
        return {index: fd.to_mont(value) if montgomery else value for index, _, value in self.named_entries()}

    @classmethod
    def from_entries(cls, table, montgomery=True):
        def get(index):
            word = table.get(index, 0)
            return fd.from_mont(word) if montgomery else word % P

        return cls(
            a=get(C_G1_SWU_A),
            b=get(C_G1_SWU_B),
            z=get(C_G1_SWU_Z),
            c2=get(C_G1_SQRT_C2),
            xnum=[get(C_G1_ISO_XNUM + k) for k in range(XNUM_TERMS)],
            xden=[get(C_G1_ISO_XDEN + k) for k in range(XDEN_TERMS)],
            ynum=[get(C_G1_ISO_YNUM + k) for k in range(YNUM_TERMS)],
            yden=[get(C_G1_ISO_YDEN + k) for k in range(YDEN_TERMS)],
        )

    def key(self):
        return tuple(value for _, _, value in self.named_entries())

    # ISOGENY EVALUATION

    def iso_map(self, point):
        """E1' to E1. A point of the kernel maps to infinity (None)."""
        if point is None:
            return None
        x, y = point
        x_den = poly_eval(self.xden + [1], x)
        y_den = poly_eval(self.yden + [1], x)
        if x_den == 0 or y_den == 0:
            return None
        x_out = poly_eval(self.xnum, x) * pow(x_den, -1, P) % P
        y_out = y * poly_eval(self.ynum, x) % P * pow(y_den, -1, P) % P
        return (x_out, y_out)

    def iso_map_projective(self, x_num, x_den, y):
        """The homogeneous form on x = x_num / x_den, as (X : Y : Z) on E1.

        Both denominators are taken to degree 15 in x_den so one Z serves both coordinates.
        A kernel point gives Z = 0 and is returned as the identity (0 : 1 : 0).
        """
        xn = homogeneous_eval(self.xnum, x_num, x_den, 15)
        xd = homogeneous_eval(self.xden + [1], x_num, x_den, 15)
        yn = homogeneous_eval(self.ynum, x_num, x_den, 15)
        yd = homogeneous_eval(self.yden + [1], x_num, x_den, 15)
        if xd == 0 or yd == 0:
            return (0, 1, 0)
        return (xn * yd % P, y * yn % P * xd % P, xd * yd % P)


def sqrt_minus_z(z):
    """The even square root of -Z."""
    root = fd.fp_sqrt(-z % P)
    if root is None:
        raise ValueError("-Z is not a square")
    return root if root % 2 == 0 else P - root

# POLYNOMIALS OVER FP (coefficient lists, low degree first)

def poly_eval(coefficients, x):
    acc = 0
    for c in reversed(coefficients):
        acc = (acc * x + c) % P
    return acc


def homogeneous_eval(coefficients, x_num, x_den, degree):
    """sum c_k x_num^k x_den^(degree - k), the value at x_num / x_den times x_den^degree."""
    acc = 0
    den_power = pow(x_den, degree - len(coefficients) + 1, P)
    for c in reversed(coefficients):
        acc = (acc * x_num + c * den_power) % P
        den_power = den_power * x_den % P
    return acc


def poly_trim(a):
    a = [c % P for c in a]
    while a and a[-1] == 0:
        a.pop()
    return a


def poly_add(a, b):
    size = max(len(a), len(b))
    return poly_trim([(a[k] if k < len(a) else 0) + (b[k] if k < len(b) else 0) for k in range(size)])


def poly_scale(a, k):
    return poly_trim([c * k for c in a])


def poly_sub(a, b):
    return poly_add(a, poly_scale(b, -1))


def poly_mul(a, b):
    if not a or not b:
        return []
    product = [0] * (len(a) + len(b) - 1)
    for i, ai in enumerate(a):
        for j, bj in enumerate(b):
            product[i + j] += ai * bj
    return poly_trim(product)


def poly_derivative(a):
    return poly_trim([k * c for k, c in enumerate(a)][1:])


def poly_divmod(a, b):
    a = poly_trim(a)
    b = poly_trim(b)
    lead_inv = pow(b[-1], -1, P)
    quotient = [0] * max(len(a) - len(b) + 1, 0)
    while len(a) >= len(b):
        factor = a[-1] * lead_inv % P
        shift = len(a) - len(b)
        quotient[shift] = factor
        a = poly_sub(a, [0] * shift + poly_scale(b, factor))
    return poly_trim(quotient), a


def poly_gcd(a, b):
    a = poly_trim(a)
    b = poly_trim(b)
    while b:
        a, b = b, poly_divmod(a, b)[1]
    return poly_scale(a, pow(a[-1], -1, P)) if a else a


def poly_powmod(base, exponent, modulus):
    result = [1]
    for bit in bin(exponent)[2:]:
        result = poly_divmod(poly_mul(result, result), modulus)[1]
        if bit == "1":
            result = poly_divmod(poly_mul(result, base), modulus)[1]
    return result


def has_root_in_fp(polynomial):
    """True when the polynomial has a root in Fp, by gcd(x^p - x, f) != 1."""
    x_p = poly_powmod([0, 1], P, polynomial)
    return len(poly_gcd(polynomial, poly_sub(x_p, [0, 1]))) > 1

# 11-TORSION OF E1

def _points_e1():
    """Points of E1 by increasing x, each with the even y."""
    x = 0
    while True:
        y = fd.fp_sqrt(x**3 + 4)
        if y is not None and y != 0:
            yield (x, y if y % 2 == 0 else P - y)
        x += 1


def torsion_basis():
    """Two independent points of order 11 of E1(Fp), the first found by increasing x."""
    cofactor = ORDER_E1 // ISOGENY_DEGREE**2
    assert ORDER_E1 % ISOGENY_DEGREE**2 == 0 and P % ISOGENY_DEGREE == 1
    basis = []
    for point in _points_e1():
        torsion = G1.mul(point, cofactor)
        if torsion is None:
            continue
        assert G1.mul(torsion, ISOGENY_DEGREE) is None, "11-part of E1(Fp) is not of exponent 11"
        if not basis:
            basis.append(torsion)
        elif torsion not in multiples(G1, basis[0], ISOGENY_DEGREE):
            basis.append(torsion)
            return basis
    return basis


def multiples(curve, point, count):
    """[k]point for k = 1 .. count - 1."""
    rows = []
    acc = None
    for _ in range(count - 1):
        acc = curve.add(acc, point)
        rows.append(acc)
    return rows


def kernel_x_values(curve, generator):
    """x([k]T) for k = 1..5, sorted."""
    points = multiples(curve, generator, ISOGENY_DEGREE)
    return sorted({point[0] for point in points[: (ISOGENY_DEGREE - 1) // 2]})

# VELU

@dataclass
class Velu:
    a: int
    b: int
    x_numerator: list  # N, monic of degree 11
    kernel_poly: list  # D, monic of degree 5; x-map = N / D^2


def velu(a, b, kernel_x):
    """Odd-degree isogeny of y^2 = x^3 + a x + b with the kernel whose nonzero x-coordinates
    are kernel_x. The x-map is x + sum(v_Q / (x - x_Q) + u_Q / (x - x_Q)^2)."""
    kernel_poly = [1]
    for xq in kernel_x:
        kernel_poly = poly_mul(kernel_poly, [-xq, 1])
    v_total = 0
    w_total = 0
    numerator = poly_mul([0, 1], poly_mul(kernel_poly, kernel_poly))
    for xq in kernel_x:
        v_q = 2 * (3 * xq * xq + a) % P
        u_q = 4 * (xq**3 + a * xq + b) % P
        v_total += v_q
        w_total += u_q + xq * v_q
        others = [1]
        for other in kernel_x:
            if other != xq:
                others = poly_mul(others, [-other, 1])
        others = poly_mul(others, others)
        term = poly_add(poly_scale([-xq, 1], v_q), [u_q])
        numerator = poly_add(numerator, poly_mul(term, others))
    return Velu((a - 5 * v_total) % P, (b - 7 * w_total) % P, numerator, kernel_poly)


def velu_map(isogeny, point):
    if point is None:
        return None
    x, y = point
    den = poly_eval(isogeny.kernel_poly, x)
    if den == 0:
        return None
    x_out = poly_eval(isogeny.x_numerator, x) * pow(den * den, -1, P) % P
    # y-map = y dX/dx = y (N' D - 2 N D') / D^3
    n_prime = poly_eval(poly_derivative(isogeny.x_numerator), x)
    d_prime = poly_eval(poly_derivative(isogeny.kernel_poly), x)
    n_value = poly_eval(isogeny.x_numerator, x)
    y_out = y * (n_prime * den - 2 * n_value * d_prime) % P * pow(den**3, -1, P) % P
    return (x_out, y_out)

# DERIVATION

def subgroup_generators(basis):
    """One generator of each of the 12 subgroups of order 11."""
    t1, t2 = basis
    generators = [t1]
    for k in range(ISOGENY_DEGREE):
        generators.append(G1.add(t2, G1.mul(t1, k)))
    return generators


def derive_isogenous_curve():
    """E1' = E1 / K for the subgroup K of order 11 whose image has A'B' != 0 and the smallest
    (A', B'). The choice depends on the subgroups only, not on the basis found."""
    basis = torsion_basis()
    options = []
    for generator in subgroup_generators(basis):
        kernel_x = kernel_x_values(G1, generator)
        forward = velu(0, 4, kernel_x)
        if forward.a != 0 and forward.b != 0:
            options.append(((forward.a, forward.b), generator, forward))
    options.sort(key=lambda item: item[0])
    _, generator, forward = options[0]
    return basis, generator, forward


def derive_dual(basis, generator, forward):
    """The 11-isogeny E1' -> E1: Velu on E1' with kernel phi(E1[11]), then (x, y) -> (u^2 x, u^3 y).

    Of the six u with u^6 = 4 / B'', we take the one that makes the composite with the forward
    isogeny [11], so the map is the dual isogeny itself.
    """
    other = next(t for t in basis if t not in multiples(G1, generator, ISOGENY_DEGREE))
    dual_generator = velu_map(forward, other)
    e1_prime = Curve("E1'", PrimeField, forward.a, forward.b)
    assert e1_prime.on_curve(dual_generator)
    dual_kernel_x = kernel_x_values(e1_prime, dual_generator)
    image = velu(forward.a, forward.b, dual_kernel_x)
    assert image.a == 0, "dual image is not a j = 0 curve"

    ratio = 4 * pow(image.b, -1, P) % P
    probe = G1_GEN
    target = G1.mul(probe, ISOGENY_DEGREE)
    middle = velu_map(image, velu_map(forward, probe))
    chosen = None
    for u in sixth_roots(ratio):
        if (u * u * middle[0] % P, pow(u, 3, P) * middle[1] % P) == target:
            chosen = u
            break
    assert chosen is not None, "no isomorphism makes the composite [11]"
    u2 = chosen * chosen % P
    u3 = u2 * chosen % P

    n = image.x_numerator
    d = image.kernel_poly
    xnum = poly_scale(n, u2)
    xden = poly_mul(d, d)
    ynum = poly_scale(poly_sub(poly_mul(poly_derivative(n), d), poly_scale(poly_mul(n, poly_derivative(d)), 2)), u3)
    yden = poly_mul(xden, d)
    assert len(xnum) == XNUM_TERMS and len(xden) == XDEN_TERMS + 1 and xden[-1] == 1
    assert len(ynum) == YNUM_TERMS and len(yden) == YDEN_TERMS + 1 and yden[-1] == 1
    return dual_kernel_x, xnum, xden[:-1], ynum, yden[:-1]


def sixth_roots(value):
    """Every u in Fp with u^6 = value, in increasing order. p - 1 = 2 * 3^2 * m with m prime to 6."""
    m = P - 1
    while m % 2 == 0:
        m //= 2
    while m % 3 == 0:
        m //= 3
    # Solve in the part of order prime to 6, then search the small part by roots of unity.
    base = pow(value, pow(6, -1, m), P)
    rest = value * pow(pow(base, 6, P), -1, P) % P
    small_order = (P - 1) // m
    generator = next(g for g in range(2, 1000) if pow(g, (P - 1) // 2, P) != 1 and pow(g, (P - 1) // 3, P) != 1)
    unity = pow(generator, m, P)
    roots = set()
    acc = 1
    for _ in range(small_order):
        if pow(acc, 6, P) == rest:
            roots.add(base * acc % P)
        acc = acc * unity % P
    return sorted(roots)

# Z SELECTION

def z_candidates(limit=64):
    """1, -1, 2, -2, ..., the search order of the suite's Z selection for a prime field."""
    for k in range(1, limit):
        yield k
        yield -k % P


def z_conditions(a, b, z):
    """The four conditions of the simplified SWU map on Z, as a dict of booleans."""
    g_at = b * pow(z * a, -1, P) % P
    g_value = (g_at**3 + a * g_at + b) % P
    return {
        "non_square": not fd.fp_is_square(z),
        "not_minus_one": z != P - 1,
        "g_minus_z_irreducible": not has_root_in_fp([(b - z) % P, a, 0, 1]),
        "g_b_over_za_square": fd.fp_is_square(g_value),
    }


def select_z(a, b):
    for z in z_candidates():
        if all(z_conditions(a, b, z).values()):
            return z
    raise RuntimeError("no Z found among small candidates")

# DERIVED TABLE

_CACHE = {}


def derive():
    if "table" in _CACHE:
        return _CACHE["table"]
    basis, generator, forward = derive_isogenous_curve()
    dual_kernel_x, xnum, xden, ynum, yden = derive_dual(basis, generator, forward)
    z = select_z(forward.a, forward.b)
    table = G1Constants(
        a=forward.a, b=forward.b, z=z, xnum=xnum, xden=xden, ynum=ynum, yden=yden, kernel_x=dual_kernel_x
    )
    _CACHE["table"] = table
    _CACHE["forward"] = forward
    _CACHE["basis"] = basis
    return table


def forward_isogeny():
    """The Velu isogeny E1 -> E1' that defines E1', for cross-checks."""
    derive()
    return _CACHE["forward"]

# CLI

def signed(value):
    return value - P if value > P // 2 else value


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.consts_g1")
    parser.add_argument("--raw", action="store_true", help="canonical values instead of Montgomery form")
    args = parser.parse_args(argv)
    table = derive()
    for index, name, value in table.named_entries():
        shown = value if args.raw else fd.to_mont(value)
        small = signed(value)
        note = f" // {name} = {small}" if abs(small) < 1 << 32 else f" // {name}"
        print(f"{index} {shown:096x}{note}")
    print("kernel x: " + " ".join(f"{x:x}" for x in table.kernel_x))
    return 0


if __name__ == "__main__":
    sys.exit(main())
