from hbv_model import consts as cs
from hbv_model import corners as cn
from hbv_model import field as fd
from hbv_model import hash_to_curve as h2c
from hbv_model import pairing as pr
from hbv_model.curve import E2, G1, G1_GEN, G2_GEN, g2_clear_cofactor
from hbv_model.field import P, R_ORDER, X_PARAM

TABLE = cs.derive()


def _g2_point(rng):
    return g2_clear_cofactor(cn.random_e2_point(rng))


def _g1_point(rng):
    return G1.mul(G1_GEN, rng.randrange(1, R_ORDER))


def _single(p_point, q_point):
    """The affine one-pair loop, kept as the reference for the shared projective loop."""
    return pr.final_exponentiation(pr.miller_loop_affine([(p_point, q_point)]))


def test_projective_steps_match_affine(rng):
    p_point, q_point = _g1_point(rng), _g2_point(rng)
    trace = []
    f = pr.miller_loop([(p_point, q_point)], trace)
    t_affine = q_point
    for _, bit, _, points in trace:
        t_affine = E2.double(t_affine)
        if bit:
            t_affine = E2.add(t_affine, q_point)
        assert pr.projective_to_affine(points[0]) == t_affine
    assert E2.mul(q_point, -X_PARAM) == t_affine
    reference = pr.miller_loop_affine([(p_point, q_point)])
    assert f != reference
    assert pr.normalized(f) == pr.normalized(reference)


def test_line_scaling(rng):
    # Each projective line is the affine line times the denominator of its slope.
    p_point, q_point = _g1_point(rng), _g2_point(rng)
    s = (rng.randrange(1, P), rng.randrange(P))
    t = (fd.f2_mul(q_point[0], s), fd.f2_mul(q_point[1], s), s)
    _, line = pr.double_step(t, p_point)
    slope = fd.f2_div(fd.f2_mul_fp(fd.f2_sqr(q_point[0]), 3), fd.f2_add(q_point[1], q_point[1]))
    scale = fd.f2_mul_fp(fd.f2_mul(t[1], t[2]), 2)
    expected = pr._affine_line(slope, q_point, p_point)
    assert line == tuple(fd.f2_mul(c, scale) for c in expected)

    t_point = E2.double(q_point)
    t = (fd.f2_mul(t_point[0], s), fd.f2_mul(t_point[1], s), s)
    _, line = pr.add_step(t, q_point, p_point)
    slope = fd.f2_div(fd.f2_sub(q_point[1], t_point[1]), fd.f2_sub(q_point[0], t_point[0]))
    scale = fd.f2_sub(t[0], fd.f2_mul(q_point[0], t[2]))
    expected = pr._affine_line(slope, t_point, p_point)
    assert line == tuple(fd.f2_mul(c, scale) for c in expected)
    assert pr.line_to_f12(line)[1] == pr.line_to_f12(line)[4] == pr.line_to_f12(line)[5] == fd.F2_ZERO


def test_trace_rows(rng):
    pairs = [(_g1_point(rng), _g2_point(rng)) for _ in range(2)]
    trace = []
    f = pr.miller_loop(pairs, trace)
    assert [row[0] for row in trace] == list(range(62, -1, -1))
    assert sum(row[1] for row in trace) == bin(-X_PARAM).count("1") - 1 == 5
    assert fd.f12_conj(trace[-1][2]) == f
    assert all(len(row[3]) == 2 for row in trace)


def test_generator_pair(rng):
    assert E2.on_curve(G2_GEN) and E2.in_subgroup(G2_GEN)
    base = pr.pairing(G1_GEN, G2_GEN)
    assert not fd.f12_is_one(base)
    assert fd.f12_is_one(fd.f12_pow(base, R_ORDER))
    assert base == _single(G1_GEN, G2_GEN)
    a = rng.randrange(1, R_ORDER)
    b = rng.randrange(1, R_ORDER)
    assert pr.pairing(G1.mul(G1_GEN, a), E2.mul(G2_GEN, b)) == fd.f12_pow(base, a * b % R_ORDER)


def test_bilinearity(rng):
    q_point = _g2_point(rng)
    p_point = _g1_point(rng)
    a = rng.randrange(1, R_ORDER)
    assert pr.pairing(G1.mul(p_point, a), q_point) == pr.pairing(p_point, E2.mul(q_point, a))
    assert pr.multi_pairing_is_one([(G1.mul(p_point, a), q_point), (G1.neg(p_point), E2.mul(q_point, a))])
    assert not pr.multi_pairing_is_one([(G1.mul(p_point, a), q_point), (p_point, E2.mul(q_point, a))])


def test_multi_pairing_matches_single_pairings(rng):
    pairs = [(_g1_point(rng), _g2_point(rng)) for _ in range(3)]
    product = fd.f12_one()
    for p_point, q_point in pairs:
        product = fd.f12_mul(product, _single(p_point, q_point))
    assert pr.multi_pairing(pairs) == product
    assert pr.multi_pairing(pairs[::-1]) == product


def test_products_one_and_not(rng):
    p1, p2 = _g1_point(rng), _g1_point(rng)
    q1, q2 = _g2_point(rng), _g2_point(rng)
    assert pr.multi_pairing_is_one([(p1, q1), (G1.neg(p1), q1)])
    assert pr.multi_pairing_is_one([(p1, q1), (p1, E2.neg(q1))])
    assert pr.multi_pairing_is_one([(p1, q1), (p2, q1), (G1.neg(G1.add(p1, p2)), q1)])
    assert pr.multi_pairing_is_one([(p1, q1), (p1, q2), (G1.neg(p1), E2.add(q1, q2))])
    assert not pr.multi_pairing_is_one([(p1, q1)])
    assert not pr.multi_pairing_is_one([(p1, q1), (p1, q1)])
    assert not pr.multi_pairing_is_one([(p1, q1), (G1.neg(p2), q1)])
    # Pairs with a point at infinity contribute one.
    assert pr.multi_pairing_is_one([(None, q1), (p1, None)])
    assert pr.multi_pairing([(p1, q1), (None, q2)]) == pr.pairing(p1, q1)


def test_128_pairs(rng):
    secrets = [rng.randrange(1, R_ORDER) for _ in range(127)]
    scalars = [rng.randrange(1, R_ORDER) for _ in range(127)]
    total = sum(s * t for s, t in zip(secrets, scalars)) % R_ORDER
    pairs = [(pr.NEG_G1, E2.mul(G2_GEN, total))]
    pairs += [(G1.mul(G1_GEN, s), E2.mul(G2_GEN, t)) for s, t in zip(secrets, scalars)]
    assert len(pairs) == pr.MAX_PAIRS
    f = pr.miller_loop(pairs)
    assert fd.f12_is_one(pr.final_exponentiation(f))
    pairs[77] = (G1.mul(G1_GEN, secrets[76] + 1), pairs[77][1])
    assert not pr.multi_pairing_is_one(pairs)


def test_final_exponentiation_split(rng):
    f = pr.miller_loop([(_g1_point(rng), _g2_point(rng))])
    easy = pr.final_exponentiation_easy(f)
    # The easy part lands in the cyclotomic subgroup, where the conjugate is the inverse.
    assert fd.f12_mul(easy, fd.f12_conj(easy)) == fd.f12_one()
    assert fd.f12_is_one(fd.f12_pow(easy, P**4 - P**2 + 1))
    final = pr.final_exponentiation_hard(easy)
    assert final == pr.final_exponentiation(f) == fd.f12_pow(f, (P**12 - 1) // R_ORDER)
    x = X_PARAM
    assert (x - 1) ** 2 * (x + P) * (x * x + P * P - 1) + 3 == 3 * pr.FINAL_HARD_EXPONENT
    assert pr.final_exponentiation_hard_cubed(easy) == fd.f12_pow(final, 3)


def test_normalized_ignores_fp6_factors(rng):
    f = pr.miller_loop([(_g1_point(rng), _g2_point(rng))])
    factor = [(rng.randrange(P), rng.randrange(P)), fd.F2_ZERO, (rng.randrange(P), rng.randrange(P)),
              fd.F2_ZERO, (rng.randrange(P), rng.randrange(P)), fd.F2_ZERO]
    assert pr.normalized(fd.f12_mul(f, factor)) == pr.normalized(f)


def test_verify_semantics(rng):
    msg = b"attestation"
    dst = b"HBV-MODEL-CHECK"
    hashed = h2c.hash_to_g2(msg, dst, TABLE)
    secrets = [rng.randrange(1, R_ORDER) for _ in range(3)]
    keys = [G1.mul(G1_GEN, s) for s in secrets]
    signature = E2.mul(hashed, sum(secrets))
    assert pr.verify_pairs([(G1.sum(keys), hashed)], signature)
    assert not pr.verify_pairs([(G1.sum(keys[:2]), hashed)], signature)
    messages = [b"m0", b"m1", b"m2"]
    points = [h2c.hash_to_g2(m, dst, TABLE) for m in messages]
    aggregate = E2.sum(E2.mul(point, s) for point, s in zip(points, secrets))
    assert pr.verify_pairs(list(zip(keys, points)), aggregate)
    assert not pr.verify_pairs(list(zip(keys, reversed(points))), aggregate)
