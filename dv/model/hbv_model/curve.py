from . import field as fd
from .field import P, R_ORDER, X_PARAM


class PrimeField:
    zero = 0
    one = 1

    @staticmethod
    def add(a, b):
        return (a + b) % P

    @staticmethod
    def sub(a, b):
        return (a - b) % P

    @staticmethod
    def neg(a):
        return -a % P

    @staticmethod
    def mul(a, b):
        return a * b % P

    @staticmethod
    def sqr(a):
        return a * a % P

    @staticmethod
    def small(k):
        return k % P

    inv = staticmethod(fd.fp_inv)
    sqrt = staticmethod(fd.fp_sqrt)
    is_square = staticmethod(fd.fp_is_square)

    @staticmethod
    def is_zero(a):
        return a == 0


class QuadraticField:
    zero = fd.F2_ZERO
    one = fd.F2_ONE
    add = staticmethod(fd.f2_add)
    sub = staticmethod(fd.f2_sub)
    neg = staticmethod(fd.f2_neg)
    mul = staticmethod(fd.f2_mul)
    sqr = staticmethod(fd.f2_sqr)
    inv = staticmethod(fd.f2_inv)
    sqrt = staticmethod(fd.f2_sqrt)
    is_square = staticmethod(fd.f2_is_square)
    is_zero = staticmethod(fd.f2_is_zero)

    @staticmethod
    def small(k):
        return (k % P, 0)


# Affine points are tuples (x, y) and None is the point at infinity. Jacobian
# coordinates are used inside scalar multiplication only.
class Curve:
    def __init__(self, name, field_ops, a, b):
        self.name = name
        self.F = field_ops
        self.a = a
        self.b = b
        self.a_zero = field_ops.is_zero(a)

    # AFFINE

    def rhs(self, x):
        F = self.F
        return F.add(F.mul(F.add(F.sqr(x), self.a), x), self.b)

    def on_curve(self, point):
        if point is None:
            return True
        x, y = point
        return self.F.sqr(y) == self.rhs(x)

    def neg(self, point):
        if point is None:
            return None
        return (point[0], self.F.neg(point[1]))

    def add(self, p1, p2):
        F = self.F
        if p1 is None:
            return p2
        if p2 is None:
            return p1
        x1, y1 = p1
        x2, y2 = p2
        if x1 == x2:
            if y1 != y2 or F.is_zero(y1):
                return None
            slope = F.mul(F.add(F.mul(F.small(3), F.sqr(x1)), self.a), F.inv(F.add(y1, y1)))
        else:
            slope = F.mul(F.sub(y2, y1), F.inv(F.sub(x2, x1)))
        x3 = F.sub(F.sub(F.sqr(slope), x1), x2)
        y3 = F.sub(F.mul(slope, F.sub(x1, x3)), y1)
        return (x3, y3)

    def double(self, point):
        return self.add(point, point)

    # JACOBIAN

    def to_jacobian(self, point):
        if point is None:
            return (self.F.one, self.F.one, self.F.zero)
        return (point[0], point[1], self.F.one)

    def from_jacobian(self, point):
        F = self.F
        X, Y, Z = point
        if F.is_zero(Z):
            return None
        zi = F.inv(Z)
        zi2 = F.sqr(zi)
        return (F.mul(X, zi2), F.mul(Y, F.mul(zi2, zi)))

    def jac_double(self, point):
        F = self.F
        X, Y, Z = point
        if F.is_zero(Z) or F.is_zero(Y):
            return (F.one, F.one, F.zero)
        yy = F.sqr(Y)
        s = F.mul(F.small(4), F.mul(X, yy))
        m = F.mul(F.small(3), F.sqr(X))
        if not self.a_zero:
            m = F.add(m, F.mul(self.a, F.sqr(F.sqr(Z))))
        x3 = F.sub(F.sqr(m), F.add(s, s))
        y3 = F.sub(F.mul(m, F.sub(s, x3)), F.mul(F.small(8), F.sqr(yy)))
        z3 = F.mul(F.add(Y, Y), Z)
        return (x3, y3, z3)

    def jac_add_affine(self, point, affine):
        """Mixed addition, with the equal and opposite cases resolved."""
        F = self.F
        if affine is None:
            return point
        X1, Y1, Z1 = point
        if F.is_zero(Z1):
            return self.to_jacobian(affine)
        x2, y2 = affine
        z1z1 = F.sqr(Z1)
        u2 = F.mul(x2, z1z1)
        s2 = F.mul(y2, F.mul(Z1, z1z1))
        h = F.sub(u2, X1)
        rr = F.sub(s2, Y1)
        if F.is_zero(h):
            if F.is_zero(rr):
                return self.jac_double(point)
            return (F.one, F.one, F.zero)
        hh = F.sqr(h)
        hhh = F.mul(h, hh)
        v = F.mul(X1, hh)
        x3 = F.sub(F.sub(F.sqr(rr), hhh), F.add(v, v))
        y3 = F.sub(F.mul(rr, F.sub(v, x3)), F.mul(Y1, hhh))
        z3 = F.mul(Z1, h)
        return (x3, y3, z3)

    def mul(self, point, k):
        if point is None or k == 0:
            return None
        if k < 0:
            point = self.neg(point)
            k = -k
        acc = self.to_jacobian(None)
        for bit in bin(k)[2:]:
            acc = self.jac_double(acc)
            if bit == "1":
                acc = self.jac_add_affine(acc, point)
        return self.from_jacobian(acc)

    def in_subgroup(self, point):
        return self.mul(point, R_ORDER) is None

    def sum(self, points):
        acc = None
        for point in points:
            acc = self.add(acc, point)
        return acc


B_G1 = 4
B_G2 = fd.f2(4, 4)

G1 = Curve("G1", PrimeField, 0, B_G1)
E2 = Curve("E2", QuadraticField, fd.F2_ZERO, B_G2)

G1_GEN = (
    0x17F1D3A73197D7942695638C4FA9AC0FC3688C4F9774B905A14E3A3F171BAC586C55E83FF97A1AEFFB3AF00ADB22C6BB,
    0x08B3F481E3AAA0F1A09E30ED741D8AE4FCF5E095D5D00AF600DB18CB2C04B3EDD03CC744A2888AE40CAA232946C5E7E1,
)

# PSI ENDOMORPHISM OF E2
# psi = untwist, Frobenius, twist. On E2 with xi = 1 + i it is
# (x, y) -> (conj(x) / xi^((p-1)/3), conj(y) / xi^((p-1)/2)).

PSI_X = fd.f2_inv(fd.f2_pow(fd.XI, (P - 1) // 3))
PSI_Y = fd.f2_inv(fd.f2_pow(fd.XI, (P - 1) // 2))


def psi(point):
    if point is None:
        return None
    x, y = point
    return (fd.f2_mul(fd.f2_conj(x), PSI_X), fd.f2_mul(fd.f2_conj(y), PSI_Y))


def psi2(point):
    return psi(psi(point))


def g2_subgroup_by_psi(point):
    """Subgroup test psi(Q) == [x]Q, the form the hardware evaluates."""
    return psi(point) == E2.mul(point, X_PARAM)


def g2_clear_cofactor(point):
    """h_eff P = [x^2 - x - 1]P + [x - 1]psi(P) + psi^2(2P)."""
    x = X_PARAM
    t1 = E2.mul(point, x * x - x - 1)
    t2 = E2.mul(psi(point), x - 1)
    t3 = psi2(E2.double(point))
    return E2.add(E2.add(t1, t2), t3)


G2_GEN = (
    (0x024AA2B2F08F0A91260805272DC51051C6E47AD4FA403B02B4510B647AE3D1770BAC0326A805BBEFD48056C8C121BDB8,
     0x13E02B6052719F607DACD3A088274F65596BD0D09920B61AB5DA61BBDC7F5049334CF11213945D57E5AC7D055D042B7E),
    (0x0CE5D527727D6E118CC9CDC6DA2E351AADFD9BAA8CBDD3A76D429A695160D12C923AC9CC3BACA289E193548608B82801,
     0x0606C4A02EA734CC32ACD2B02BC28B99CB3E287E85A763AF267492AB572E99AB3F370D275CEC1DA1AAA9075FF05F79BE),
)

# G1 ENDOMORPHISM
# sigma(x, y) = (beta x, y) with beta = 2^((p-1)/3), one of the two primitive cube roots of
# unity in Fp. With this beta, sigma acts on G1 as -[x^2]. The other root, beta^2, gives
# the eigenvalue x^2 - 1 instead.

BETA = pow(2, (P - 1) // 3, P)
SIGMA_EIGENVALUE = -X_PARAM**2 % R_ORDER
SUBGROUP_LADDER_SCALAR = X_PARAM**2


def sigma(point):
    if point is None:
        return None
    return (BETA * point[0] % P, point[1])


def ladder_incomplete(curve, point, k):
    """[k]P by double-and-add with plain Jacobian formulas and no special cases, k > 0.

    Once the accumulator reaches infinity its Z stays zero, as in a ladder that has no
    complete formulas.
    """
    F = curve.F
    x2, y2 = point
    acc = (x2, y2, F.one)
    for bit in bin(k)[3:]:
        X, Y, Z = acc
        yy = F.sqr(Y)
        s = F.mul(F.small(4), F.mul(X, yy))
        m = F.mul(F.small(3), F.sqr(X))
        x3 = F.sub(F.sqr(m), F.add(s, s))
        acc = (x3, F.sub(F.mul(m, F.sub(s, x3)), F.mul(F.small(8), F.sqr(yy))), F.mul(F.add(Y, Y), Z))
        if bit == "1":
            X, Y, Z = acc
            zz = F.sqr(Z)
            h = F.sub(F.mul(x2, zz), X)
            rr = F.sub(F.mul(y2, F.mul(Z, zz)), Y)
            hh = F.sqr(h)
            hhh = F.mul(h, hh)
            v = F.mul(X, hh)
            x3 = F.sub(F.sub(F.sqr(rr), hhh), F.add(v, v))
            acc = (x3, F.sub(F.mul(rr, F.sub(v, x3)), F.mul(Y, hhh)), F.mul(Z, h))
    return acc


def g1_subgroup_by_sigma(point):
    """sigma(P) == -[x^2]P, failing whenever the ladder ends at Z = 0.

    The x = 0 point of order 3 and the other small-order points reach infinity inside the
    ladder, and a ladder without complete formulas then ends at Z = 0.
    """
    ladder = ladder_incomplete(G1, point, SUBGROUP_LADDER_SCALAR)
    if ladder[2] == 0:
        return False
    return sigma(point) == G1.neg(G1.from_jacobian(ladder))

# COMPLETE ADDITION ON G1
# Homogeneous projective (X : Y : Z), infinity (0 : 1 : 0). The formulas have no exceptional
# case for a = 0, so a repeated key and keys summing to infinity need no branch.

B3_G1 = 3 * B_G1


def g1_to_projective(point):
    return (0, 1, 0) if point is None else (point[0], point[1], 1)


def g1_from_projective(point):
    X, Y, Z = point
    if Z == 0:
        return None
    z_inv = pow(Z, -1, P)
    return (X * z_inv % P, Y * z_inv % P)


def g1_add_complete(p1, p2):
    X1, Y1, Z1 = p1
    X2, Y2, Z2 = p2
    t0 = X1 * X2 % P
    t1 = Y1 * Y2 % P
    t2 = Z1 * Z2 % P
    t3 = ((X1 + Y1) * (X2 + Y2) - t0 - t1) % P
    t4 = ((Y1 + Z1) * (Y2 + Z2) - t1 - t2) % P
    y3 = ((X1 + Z1) * (X2 + Z2) - t0 - t2) % P
    t0 = 3 * t0 % P
    t2 = B3_G1 * t2 % P
    z3 = (t1 + t2) % P
    t1 = (t1 - t2) % P
    y3 = B3_G1 * y3 % P
    x3 = (t3 * t1 - t4 * y3) % P
    y3 = (y3 * t0 + t1 * z3) % P
    z3 = (z3 * t4 + t0 * t3) % P
    return (x3, y3, z3)


def g1_aggregate_tree(points):
    """Sum of affine keys by a balanced tree of complete additions, as affine or None."""
    level = [g1_to_projective(point) for point in points]
    while len(level) > 1:
        pairs = [g1_add_complete(level[k], level[k + 1]) for k in range(0, len(level) - 1, 2)]
        if len(level) % 2:
            pairs.append(level[-1])
        level = pairs
    return g1_from_projective(level[0]) if level else None
