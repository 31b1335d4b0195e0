import galois

from hbv_model import field as fd
from hbv_model.field import P

GF = galois.GF(P, primitive_element=2, verify=False)  # skip the factorization of p - 1


def _random_fp(rng, count):
    return [rng.randrange(P) for _ in range(count)]


def test_fp_against_galois(rng):
    a_values = _random_fp(rng, 64) + [0, 1, P - 1]
    b_values = _random_fp(rng, 64) + [P - 1, 1, 2]
    for a, b in zip(a_values, b_values):
        ga, gb = GF(a), GF(b)
        assert int(ga * gb) == a * b % P
        assert int(ga + gb) == (a + b) % P
        assert int(ga - gb) == (a - b) % P
        if b:
            assert int(gb**-1) == fd.fp_inv(b)
        symbol = int(ga ** ((P - 1) // 2))
        assert symbol == (0 if a == 0 else 1 if fd.fp_is_square(a) else P - 1)
        root = fd.fp_sqrt(a)
        if root is not None:
            assert int(GF(root) ** 2) == a


def test_montgomery_round_trip(rng):
    for a in _random_fp(rng, 32) + [0, 1, P - 1]:
        mont = fd.to_mont(a)
        assert mont < P and fd.from_mont(mont) == a
        assert int(GF(a) * GF(pow(2, 384, P))) == mont


def test_fp2_field_laws(rng):
    i = (0, 1)
    assert fd.f2_sqr(i) == fd.f2(-1)
    for _ in range(32):
        a = tuple(_random_fp(rng, 2))
        b = tuple(_random_fp(rng, 2))
        assert fd.f2_mul(a, fd.f2_inv(a)) == fd.F2_ONE
        assert fd.f2_sqr(a) == fd.f2_mul(a, a)
        assert fd.f2_mul_xi(a) == fd.f2_mul(a, fd.XI)
        assert fd.f2_pow(a, P) == fd.f2_conj(a)
        assert fd.f2_mul(a, b) == fd.f2_mul(b, a)
        square = fd.f2_sqr(a)
        root = fd.f2_sqrt(square)
        assert root in (a, fd.f2_neg(a))
        # A non-square times a square is a non-square.
        assert fd.f2_sqrt(fd.f2_mul(square, fd.XI)) is None
        assert not fd.f2_is_square(fd.f2_mul(square, fd.XI))


def test_fp2_against_galois_extension(rng):
    # Fp2 products cross-checked through two Fp products in galois.
    for _ in range(16):
        a0, a1, b0, b1 = _random_fp(rng, 4)
        c0 = GF(a0) * GF(b0) - GF(a1) * GF(b1)
        c1 = GF(a0) * GF(b1) + GF(a1) * GF(b0)
        assert fd.f2_mul((a0, a1), (b0, b1)) == (int(c0), int(c1))


def test_sgn0_and_sign_rule(rng):
    assert fd.f2_sgn0((0, 1)) == 1 and fd.f2_sgn0((0, 2)) == 0 and fd.f2_sgn0((3, 2)) == 1
    assert fd.f2_sgn0((2, 1)) == 0 and fd.f2_sgn0(fd.F2_ZERO) == 0
    assert fd.f2_lex_largest((0, P - 1)) and not fd.f2_lex_largest((P - 1, 1))
    assert fd.f2_lex_largest((P - 1, 0)) and not fd.f2_lex_largest((fd.HALF_P, 0))


def _random_f12(rng):
    return [tuple(_random_fp(rng, 2)) for _ in range(6)]


def test_fp12_inverse_and_frobenius(rng):
    for _ in range(3):
        a = _random_f12(rng)
        b = _random_f12(rng)
        assert fd.f12_is_one(fd.f12_mul(a, fd.f12_inv(a)))
        assert fd.f12_mul(a, b) == fd.f12_mul(b, a)
        assert fd.f12_frobenius(a) == fd.f12_pow(a, P)
        assert fd.f12_frobenius(a, 2) == fd.f12_frobenius(fd.f12_frobenius(a))
        assert fd.f12_conj(a) == fd.f12_frobenius(a, 6)
