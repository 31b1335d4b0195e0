import galois
import numpy as np
from cryptography.hazmat.primitives import hashes

from hbv_model import consts_g1 as cg
from hbv_model import field as fd
from hbv_model import hash_to_g1 as h1
from hbv_model.curve import G1
from hbv_model.field import P, R_ORDER

TABLE = cg.derive()
GF = galois.GF(P, primitive_element=2, verify=False)
DST = b"BLS_SIG_BLS12381G1_XMD:SHA-256_SSWU_RO_NUL_"


def _sha256(data):
    digest = hashes.Hash(hashes.SHA256())
    digest.update(data)
    return digest.finalize()


def _xmd_128(msg, dst):
    """expand_message_xmd to 128 bytes, written out separately from the model."""
    dst_prime = dst + bytes([len(dst)])
    b0 = _sha256(b"\x00" * 64 + msg + b"\x00\x80" + b"\x00" + dst_prime)
    blocks = [_sha256(b0 + b"\x01" + dst_prime)]
    for index in (2, 3, 4):
        mixed = bytes(x ^ y for x, y in zip(b0, blocks[-1]))
        blocks.append(_sha256(mixed + bytes([index]) + dst_prime))
    return b"".join(blocks)


def _random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def test_expand_128_against_library(rng):
    for _ in range(24):
        msg = _random_bytes(rng, rng.choice([0, 1, 32, 55, 56, 64, 119, rng.randrange(4097)]))
        dst = _random_bytes(rng, rng.choice([1, 43, 64, 255, rng.randrange(1, 256)]))
        uniform = h1.expand_message_xmd(msg, dst, h1.UNIFORM_BYTES)
        assert uniform == _xmd_128(msg, dst)
        words = h1.load_buffer_words(uniform)
        assert len(words) == 4 and b"".join(word.to_bytes(32, "big") for word in words) == uniform
        u0, u1 = h1.hash_to_field_g1(msg, dst)
        assert u0 == int.from_bytes(uniform[:64], "big") % P and u1 == int.from_bytes(uniform[64:], "big") % P


def test_hash_output_in_g1(rng):
    for length in (0, 3, 32, 100, rng.randrange(4097)):
        msg = _random_bytes(rng, length)
        point = h1.hash_to_g1(msg, DST)
        assert point is not None and G1.on_curve(point)
        assert G1.mul(point, R_ORDER) is None
        u0, u1 = h1.hash_to_field_g1(msg, DST)
        points = h1.map_pair_g1(u0, u1)
        assert point == G1.mul(points["sum"], 0xD201000000010001)
        assert points["sum"] == G1.add(TABLE.iso_map(points["swu0"]), TABLE.iso_map(points["swu1"]))


def test_map_against_reference(rng):
    for _ in range(40):
        u = rng.randrange(P)
        trace = {}
        point = h1.map_to_curve_g1(u, TABLE, trace)
        assert point == h1.map_to_curve_g1_reference(u, TABLE)
        assert TABLE.curve.on_curve(point)
        assert fd.fp_sgn0(point[1]) == fd.fp_sgn0(u)
        assert point[0] == trace["x_num"] * pow(trace["x_den"], -1, P) % P


def test_map_against_galois(rng):
    """Each step of the straight-line map, redone in galois's GF(p)."""
    a, b, z = GF(TABLE.a), GF(TABLE.b), GF(TABLE.z)
    one = GF(1)
    for index in range(24):
        u_int = h1.exceptional_u_values_g1()[index] if index < 3 else rng.randrange(P)
        u = GF(u_int)
        tv1 = z * u**2
        tv2 = tv1**2 + tv1
        tv3 = b * (tv2 + one)
        tv4 = a * (z if tv2 == 0 else -tv2)
        gx_num = (tv3**2 + a * tv4**2) * tv3 + b * tv4**3
        gx_den = tv4**3
        ratio = gx_num / gx_den
        if ratio.is_square():
            x, y = tv3 / tv4, _gf_sqrt(ratio)
        else:
            x, y = tv1 * tv3 / tv4, _gf_sqrt(z * ratio) * tv1 * u
        if int(y) % 2 != u_int % 2:
            y = -y
        trace = {}
        point = h1.map_to_curve_g1(u_int, TABLE, trace)
        assert point == (int(x), int(y))
        assert trace["gx1_square"] == bool(ratio.is_square())
        assert trace["exceptional"] == (index < 3)
        image = TABLE.iso_map(point)
        xnum = galois.Poly(TABLE.xnum[::-1], field=GF)
        xden = galois.Poly(([1] + TABLE.xden[::-1]), field=GF)
        ynum = galois.Poly(TABLE.ynum[::-1], field=GF)
        yden = galois.Poly(([1] + TABLE.yden[::-1]), field=GF)
        assert image == (int(xnum(x) / xden(x)), int(y * ynum(x) / yden(x)))


def _gf_sqrt(value):
    root = np.sqrt(value)
    assert root**2 == value
    return root


def test_sqrt_ratio(rng):
    for _ in range(24):
        u, v = rng.randrange(P), rng.randrange(1, P)
        is_square, root = h1.sqrt_ratio_g1(u, v, TABLE)
        ratio = u * pow(v, -1, P) % P
        assert is_square == fd.fp_is_square(ratio)
        assert root * root % P == (ratio if is_square else TABLE.z * ratio % P)


def test_exceptional_u_values(rng):
    values = h1.exceptional_u_values_g1()
    assert len(values) == 3 and values[0] == 0
    for u in values:
        trace = {}
        point = h1.map_to_curve_g1(u, TABLE, trace)
        assert trace["exceptional"] and (TABLE.z**2 * u**4 + TABLE.z * u**2) % P == 0
        assert point == h1.map_to_curve_g1_reference(u, TABLE) and TABLE.curve.on_curve(point)
    # u = 0 gives x = B'/(Z A'), whose g is a square by the choice of Z.
    x, y = h1.map_to_curve_g1(0, TABLE)
    assert x == TABLE.b * pow(TABLE.z * TABLE.a, -1, P) % P and y % 2 == 0


def test_kernel_u_values(rng):
    rows = h1.kernel_u_values_g1()
    assert len(rows) == len({u for u, _, _ in rows})
    assert {kernel_x for _, _, kernel_x in rows} <= set(TABLE.kernel_x)
    assert {candidate for _, candidate, _ in rows} == {"x1", "x2"}
    for u, candidate, kernel_x in rows:
        trace = {}
        point = h1.map_to_curve_g1(u, TABLE, trace)
        assert point == h1.map_to_curve_g1_reference(u, TABLE)
        assert point[0] == kernel_x and trace["gx1_square"] == (candidate == "x1")
        assert h1.iso_map_g1(point, TABLE) is None
        assert TABLE.iso_map_projective(trace["x_num"], trace["x_den"], trace["y"]) == (0, 1, 0)
        # With the other input random, the hash is the cleared image of that input alone.
        other = rng.randrange(P)
        points = h1.map_pair_g1(u, other)
        assert points["sum"] == points["iso1"] and points["clear"] == h1.clear_cofactor_g1(points["iso1"])
        assert G1.mul(points["clear"], R_ORDER) is None


def test_opposite_pair(rng):
    u0, u1 = h1.opposite_u_pair_g1()
    assert (u0 + u1) % P == 0
    points = h1.map_pair_g1(u0, u1)
    assert points["iso0"] is not None and points["iso1"] == G1.neg(points["iso0"])
    assert points["sum"] is None and points["clear"] is None


def test_projective_image(rng):
    for _ in range(8):
        u = rng.randrange(P)
        trace = {}
        point = h1.map_to_curve_g1(u, TABLE, trace)
        x, y, z = TABLE.iso_map_projective(trace["x_num"], trace["x_den"], trace["y"])
        assert z != 0 and (y * y * z - x**3 - 4 * z**3) % P == 0
        inverse = pow(z, -1, P)
        assert (x * inverse % P, y * inverse % P) == TABLE.iso_map(point)


def test_cofactor_clearing(rng):
    assert h1.H_EFF == 0xD201000000010001
    for _ in range(3):
        while True:
            x = rng.randrange(P)
            y = fd.fp_sqrt(x**3 + 4)
            if y is not None:
                break
        point = (x, y)
        cleared = h1.clear_cofactor_g1(point)
        assert cleared == G1.mul(point, h1.H_EFF)
        assert G1.mul(cleared, R_ORDER) is None
