from hbv_model import consts as cs
from hbv_model import corners as cn
from hbv_model import field as fd
from hbv_model import hash_to_curve as h2c
from hbv_model import pairing as pr
from hbv_model.curve import E2, G1, G1_GEN, g2_clear_cofactor
from hbv_model.field import R_ORDER

TABLE = cs.derive()


def _g2_point(rng):
    return g2_clear_cofactor(cn.random_e2_point(rng))


def test_bilinearity(rng):
    q_point = _g2_point(rng)
    base = pr.pairing(G1_GEN, q_point)
    assert not fd.f12_is_one(base)
    assert fd.f12_is_one(fd.f12_pow(base, R_ORDER))
    a = rng.randrange(1, R_ORDER)
    b = rng.randrange(1, R_ORDER)
    assert pr.pairing(G1.mul(G1_GEN, a), E2.mul(q_point, b)) == fd.f12_pow(base, a * b % R_ORDER)
    assert pr.pairing(G1.mul(G1_GEN, a), q_point) == pr.pairing(G1_GEN, E2.mul(q_point, a))


def test_multi_pairing_products(rng):
    q1 = _g2_point(rng)
    q2 = _g2_point(rng)
    p1 = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    product = fd.f12_mul(pr.pairing(p1, q1), pr.pairing(p1, q2))
    assert product == pr.final_exponentiation(pr.miller_loop([(p1, q1), (p1, q2)]))
    assert pr.pairing(p1, E2.add(q1, q2)) == product
    assert pr.multi_pairing_is_one([(p1, q1), (G1.neg(p1), q1)])
    assert pr.multi_pairing_is_one([(None, q1), (p1, None)])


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
