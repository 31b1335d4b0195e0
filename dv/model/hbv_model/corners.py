from . import encoding as enc
from . import field as fd
from .curve import E2, G1
from .field import P, R_ORDER, X_PARAM

G1_COFACTOR = (X_PARAM - 1) ** 2 // 3
G2_COFACTOR = (
    X_PARAM**8 - 4 * X_PARAM**7 + 5 * X_PARAM**6 - 4 * X_PARAM**4 + 6 * X_PARAM**3
    - 4 * X_PARAM**2 - 4 * X_PARAM + 13
) // 9
G1_ORDER = G1_COFACTOR * R_ORDER
G2_ORDER = G2_COFACTOR * R_ORDER

# x = 0 gives y^2 = 4, a point of order 3.
G1_ORDER3 = (0, 2)


def random_g1_point(rng):
    while True:
        x = rng.randrange(P)
        y = fd.fp_sqrt(G1.rhs(x))
        if y is not None:
            return (x, y)


def random_e2_point(rng):
    while True:
        x = (rng.randrange(P), rng.randrange(P))
        y = fd.f2_sqrt(E2.rhs(x))
        if y is not None:
            return (x, y)


def g1_outside_subgroup(rng):
    while True:
        point = random_g1_point(rng)
        if not G1.in_subgroup(point):
            return point


def g2_outside_subgroup(rng):
    while True:
        point = random_e2_point(rng)
        if not E2.in_subgroup(point):
            return point


def g2_of_order(order, rng):
    """A point of E2 of exactly the given prime order, which must divide the group order."""
    assert G2_ORDER % order == 0
    cofactor = G2_ORDER
    while cofactor % order == 0:
        cofactor //= order
    while True:
        point = E2.mul(random_e2_point(rng), cofactor)
        if point is None:
            continue
        while E2.mul(point, order) is not None:
            point = E2.mul(point, order)
        return point


def g1_torsion_point(prime, rng):
    """A point of the highest order prime^k that a random point gives, with that order."""
    assert G1_COFACTOR % prime == 0
    cofactor = G1_ORDER
    while cofactor % prime == 0:
        cofactor //= prime
    while True:
        point = G1.mul(random_g1_point(rng), cofactor)
        if point is None:
            continue
        order = 1
        probe = point
        while probe is not None:
            probe = G1.mul(probe, prime)
            order *= prime
        return point, order


# Prime factors of the G1 cofactor (x - 1)^2 / 3, with their exponents.
G1_COFACTOR_FACTORS = {3: 1, 11: 2, 10177: 2, 859267: 2, 52437899: 2}


def g1_x_off_curve(rng):
    while True:
        x = rng.randrange(P)
        if not fd.fp_is_square(G1.rhs(x)):
            return x


def g2_x_off_curve(rng):
    while True:
        x = (rng.randrange(P), rng.randrange(P))
        if not fd.f2_is_square(E2.rhs(x)):
            return x


def with_flags(data, set_bits=0, clear_bits=0):
    out = bytearray(data)
    out[0] = (out[0] | set_bits) & ~clear_bits & 0xFF
    return bytes(out)


def raw_x_encoding(x_words, flags):
    """Compressed encoding of arbitrary coordinate words, which may be p or above."""
    data = bytearray(b"".join(word.to_bytes(48, "big") for word in x_words))
    data[0] |= flags
    return bytes(data)


INFINITY_G1 = enc.g1_compress(None)
INFINITY_G2 = enc.g2_compress(None)
