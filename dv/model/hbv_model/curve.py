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


# Cube root of unity in Fp used by the G1 endomorphism sigma(x, y) = (beta x, y).
BETA = pow(2, (P - 1) // 3, P)
