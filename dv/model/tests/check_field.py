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


# FP12 AGAINST GALOIS
# galois cannot build GF(p^12) in reasonable time (its construction did not finish in five
# minutes), so the cross-check uses galois polynomials over GF(p) modulo the minimal
# polynomial of w. From w^6 = 1 + i and i^2 = -1 it is x^12 - 2x^6 + 2, and
# sum (a_k + b_k i) w^k maps to sum (a_k - b_k) w^k + b_k w^(k+6).

MODULUS = galois.Poly([1, 0, 0, 0, 0, 0, P - 2, 0, 0, 0, 0, 0, 2], field=GF)


def _to_poly(a):
    coefficients = [0] * 12
    for k, (c0, c1) in enumerate(a):
        coefficients[k] = (c0 - c1) % P
        coefficients[k + 6] = c1
    return galois.Poly(coefficients, field=GF, order="asc")


def _compose(a, image):
    """a(image) modulo the modulus, which is a^(p^k) when image is x^(p^k)."""
    acc = galois.Poly([0], field=GF)
    for c in a.coeffs:
        acc = (acc * image + galois.Poly([c], field=GF)) % MODULUS
    return acc


def test_fp12_modulus_is_irreducible(rng):
    assert MODULUS.is_irreducible()
    w = _to_poly([fd.F2_ZERO, fd.F2_ONE] + [fd.F2_ZERO] * 4)
    assert pow(w, 6, MODULUS) == _to_poly(fd.f12_from_fp2(fd.XI))
    assert _to_poly(fd.f12_from_fp2((0, 1))) ** 2 % MODULUS == _to_poly(fd.f12_from_fp2(fd.f2(-1)))


def test_fp12_against_galois(rng):
    x = galois.Poly([1, 0], field=GF)
    frobenius = {1: pow(x, P, MODULUS)}
    frobenius[2] = _compose(frobenius[1], frobenius[1])
    frobenius[3] = _compose(frobenius[2], frobenius[1])
    frobenius[6] = _compose(frobenius[3], frobenius[3])
    assert frobenius[6] == (-x) % MODULUS
    sparse = [(rng.randrange(P), rng.randrange(P)), fd.F2_ZERO, (rng.randrange(P), 0), (rng.randrange(P), 5),
              fd.F2_ZERO, fd.F2_ZERO]
    elements = [_random_f12(rng) for _ in range(6)] + [sparse, fd.f12_one()]
    for a, b in zip(elements, elements[1:] + elements[:1]):
        pa, pb = _to_poly(a), _to_poly(b)
        assert _to_poly(fd.f12_mul(a, b)) == pa * pb % MODULUS
        assert _to_poly(fd.f12_sqr(a)) == pa * pa % MODULUS
        gcd, inverse, _ = galois.egcd(pa, MODULUS)
        assert gcd == galois.Poly([1], field=GF)
        assert _to_poly(fd.f12_inv(a)) == inverse % MODULUS
        for power in (1, 2, 3, 6):
            assert _to_poly(fd.f12_frobenius(a, power)) == _compose(pa, frobenius[power]), power
        assert _to_poly(fd.f12_conj(a)) == _compose(pa, frobenius[6])
