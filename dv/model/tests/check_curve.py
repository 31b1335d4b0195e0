from hbv_model import corners as cn
from hbv_model import encoding as enc
from hbv_model import field as fd
from hbv_model import consts as cs
from hbv_model import curve as cv
from hbv_model.curve import E2, G1, G1_GEN, X_PARAM, g2_clear_cofactor, g2_subgroup_by_psi, psi, BETA
from hbv_model.encoding import DecodeError, Status
from hbv_model.field import P, R_ORDER


def _status(function, *args):
    try:
        function(*args)
    except DecodeError as error:
        return error.status
    return Status.OK


def _g2_subgroup_point(rng):
    return g2_clear_cofactor(cn.random_e2_point(rng))


def test_group_orders(rng):
    assert G1.on_curve(G1_GEN) and G1.in_subgroup(G1_GEN)
    assert G1.mul(cn.random_g1_point(rng), cn.G1_ORDER) is None
    assert E2.mul(cn.random_e2_point(rng), cn.G2_ORDER) is None
    assert G1.mul(cn.G1_ORDER3, 3) is None and G1.double(cn.G1_ORDER3) is not None


def test_jacobian_matches_affine(rng):
    for curve, point in ((G1, cn.random_g1_point(rng)), (E2, cn.random_e2_point(rng))):
        acc = None
        for k in range(1, 12):
            acc = curve.add(acc, point)
            assert curve.mul(point, k) == acc
        assert curve.mul(point, -5) == curve.neg(curve.mul(point, 5))
        assert curve.add(point, curve.neg(point)) is None


def test_psi_and_cofactor_clearing(rng):
    for _ in range(3):
        point = _g2_subgroup_point(rng)
        assert E2.on_curve(point) and E2.in_subgroup(point)
        assert psi(point) == E2.mul(point, X_PARAM)
        assert g2_subgroup_by_psi(point)
        # On G2, psi acts as [x], so h_eff reduces to 4x^2 - 2x - 1 there.
        assert g2_clear_cofactor(point) == E2.mul(point, 4 * X_PARAM**2 - 2 * X_PARAM - 1)
    outside = cn.g2_outside_subgroup(rng)
    assert not g2_subgroup_by_psi(outside)
    assert not g2_subgroup_by_psi(cn.g2_of_order(13, rng))


def test_g1_endomorphism(rng):
    assert BETA != 1 and pow(BETA, 3, P) == 1
    assert cv.SIGMA_EIGENVALUE == -X_PARAM**2 % R_ORDER
    eigenvalue = cv.SIGMA_EIGENVALUE
    assert (eigenvalue * eigenvalue + eigenvalue + 1) % R_ORDER == 0
    # The fixed table holds this beta in Montgomery form.
    fixed = {index: value for index, _, value in cs.fixed_entries()}
    assert fixed[18] == fd.to_mont(BETA)
    for _ in range(3):
        point = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
        assert G1.on_curve(cv.sigma(point))
        assert cv.sigma(point) == G1.mul(point, eigenvalue) == G1.neg(G1.mul(point, X_PARAM**2))
        # The other cube root gives the other eigenvalue, x^2 - 1.
        other = (BETA * BETA % P * point[0] % P, point[1])
        assert other == G1.mul(point, X_PARAM**2 - 1) != cv.sigma(point)


def test_g1_subgroup_by_sigma(rng):
    for _ in range(4):
        point = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
        assert cv.g1_subgroup_by_sigma(point)
        assert cv.ladder_incomplete(G1, point, cv.SUBGROUP_LADDER_SCALAR)[2] != 0
    for _ in range(4):
        point = cn.g1_outside_subgroup(rng)
        assert not cv.g1_subgroup_by_sigma(point) and not G1.in_subgroup(point)
    # Every prime of the cofactor, alone and added to a subgroup point.
    product = 1
    for prime, exponent in cn.G1_COFACTOR_FACTORS.items():
        product *= prime**exponent
    assert product == cn.G1_COFACTOR
    for prime in cn.G1_COFACTOR_FACTORS:
        point, order = cn.g1_torsion_point(prime, rng)
        assert order == prime
        assert not cv.g1_subgroup_by_sigma(point)
        assert not cv.g1_subgroup_by_sigma(G1.add(point, G1_GEN))


def test_g1_ladder_through_infinity(rng):
    # The order-3 point (x = 0) and order-11 points reach infinity inside the ladder. The ladder
    # then ends at Z = 0, and for x = 0 it ends at (0, 0, 0), which a cross-multiplied
    # comparison with sigma(P) would accept. The rule on Z rejects both.
    ladder = cv.ladder_incomplete(G1, cn.G1_ORDER3, cv.SUBGROUP_LADDER_SCALAR)
    assert ladder == (0, 0, 0)
    x_sigma, y_sigma = cv.sigma(cn.G1_ORDER3)
    X, Y, Z = ladder
    assert x_sigma * Z * Z % P == X and -y_sigma * Z**3 % P == Y
    assert not cv.g1_subgroup_by_sigma(cn.G1_ORDER3)
    point, _ = cn.g1_torsion_point(11, rng)
    assert cv.ladder_incomplete(G1, point, cv.SUBGROUP_LADDER_SCALAR)[2] == 0
    assert not cv.g1_subgroup_by_sigma(point)
    # With exact arithmetic, [x^2]P = P for these points, because x = 1 modulo 3 and 11.
    assert X_PARAM % 3 == 1 and X_PARAM % 11 == 1
    assert G1.mul(cn.G1_ORDER3, X_PARAM**2) == cn.G1_ORDER3


def test_g1_complete_addition(rng):
    key = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    other = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    operands = [(key, other), (key, key), (key, G1.neg(key)), (None, key), (key, None), (None, None),
                (cn.G1_ORDER3, cn.G1_ORDER3), (cn.G1_ORDER3, G1.neg(cn.G1_ORDER3))]
    for p1, p2 in operands:
        total = cv.g1_add_complete(cv.g1_to_projective(p1), cv.g1_to_projective(p2))
        assert cv.g1_from_projective(total) == G1.add(p1, p2)
    assert cv.g1_aggregate_tree([key] * 128) == G1.mul(key, 128)
    assert cv.g1_aggregate_tree([key, G1.neg(key)]) is None
    assert cv.g1_aggregate_tree([key, G1.neg(key), other]) == other
    keys = [G1.mul(G1_GEN, rng.randrange(1, R_ORDER)) for _ in range(7)]
    assert cv.g1_aggregate_tree(keys + [G1.neg(G1.sum(keys))]) is None
    assert cv.g1_aggregate_tree(keys) == G1.sum(keys)


def test_encoding_round_trip(rng):
    for _ in range(8):
        key = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
        assert enc.decode_g1_key(enc.g1_compress(key), False) == key
        assert enc.decode_g1_key(enc.g1_uncompressed(key), True) == key
        sig = _g2_subgroup_point(rng)
        assert enc.decode_g2_signature(enc.g2_compress(sig)) == sig
        assert enc.g2_compress(E2.neg(sig)) != enc.g2_compress(sig)


def test_rejections_g1(rng):
    key = enc.g1_compress(G1.mul(G1_GEN, rng.randrange(1, R_ORDER)))
    decode = lambda data: _status(enc.decode_g1_key, data, False)
    assert decode(key) == Status.OK
    assert decode(cn.INFINITY_G1) == Status.INFINITY
    assert decode(cn.with_flags(cn.INFINITY_G1, enc.FLAG_S)) == Status.BAD_FLAGS
    assert decode(cn.INFINITY_G1[:47] + b"\x01") == Status.BAD_FLAGS
    assert decode(cn.with_flags(cn.INFINITY_G1, 0x01)) == Status.BAD_FLAGS
    assert decode(cn.with_flags(key, 0, enc.FLAG_C)) == Status.BAD_FLAGS
    assert decode(cn.raw_x_encoding([P], enc.FLAG_C)) == Status.X_OUT_OF_RANGE
    assert decode(cn.raw_x_encoding([(1 << 381) - 1], enc.FLAG_C)) == Status.X_OUT_OF_RANGE
    assert decode(cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)) == Status.NOT_ON_CURVE
    assert decode(enc.g1_compress(cn.G1_ORDER3)) == Status.NOT_IN_SUBGROUP
    assert decode(enc.g1_compress(cn.g1_outside_subgroup(rng))) == Status.NOT_IN_SUBGROUP
    assert decode(enc.g1_compress(cn.g1_torsion_point(11, rng)[0])) == Status.NOT_IN_SUBGROUP
    # Both signs decompress to the point they encode.
    point = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    for candidate in (point, G1.neg(point)):
        assert enc.decode_g1_key(enc.g1_compress(candidate), False) == candidate


def test_rejections_g1_affine(rng):
    key = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    decode = lambda data: _status(enc.decode_g1_key, data, True)
    data = enc.g1_uncompressed(key)
    assert decode(data) == Status.OK
    assert decode(enc.g1_uncompressed(None)) == Status.INFINITY
    assert decode(cn.with_flags(data, enc.FLAG_C)) == Status.BAD_FLAGS
    assert decode(cn.with_flags(data, enc.FLAG_S)) == Status.BAD_FLAGS
    assert decode(P.to_bytes(48, "big") + data[48:]) == Status.X_OUT_OF_RANGE
    assert decode(data[:48] + P.to_bytes(48, "big")) == Status.X_OUT_OF_RANGE
    assert decode(data[:48] + ((key[1] + 1) % P).to_bytes(48, "big")) == Status.NOT_ON_CURVE
    # Trusted keys are not subgroup-checked.
    assert decode(enc.g1_uncompressed(cn.G1_ORDER3)) == Status.OK
    assert decode(enc.g1_uncompressed(cn.g1_outside_subgroup(rng))) == Status.OK
    assert decode(enc.g1_uncompressed((0, 0))) == Status.NOT_ON_CURVE
    assert decode(data[:48] + (P - 1).to_bytes(48, "big")) == Status.NOT_ON_CURVE


def test_rejections_g2(rng):
    sig = enc.g2_compress(_g2_subgroup_point(rng))
    decode = lambda data: _status(enc.decode_g2_signature, data)
    assert decode(sig) == Status.OK
    assert decode(cn.INFINITY_G2) == Status.INFINITY
    assert decode(cn.INFINITY_G2[:95] + b"\x80") == Status.BAD_FLAGS
    assert decode(cn.with_flags(cn.INFINITY_G2, enc.FLAG_S)) == Status.BAD_FLAGS
    assert decode(cn.with_flags(sig, 0, enc.FLAG_C)) == Status.BAD_FLAGS
    assert decode(cn.raw_x_encoding([P, 1], enc.FLAG_C)) == Status.X_OUT_OF_RANGE
    assert decode(cn.raw_x_encoding([1, P], enc.FLAG_C)) == Status.X_OUT_OF_RANGE
    x = cn.g2_x_off_curve(rng)
    assert decode(cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C)) == Status.NOT_ON_CURVE
    assert decode(enc.g2_compress(cn.g2_outside_subgroup(rng))) == Status.NOT_IN_SUBGROUP
    assert decode(enc.g2_compress(cn.g2_of_order(13, rng))) == Status.NOT_IN_SUBGROUP
