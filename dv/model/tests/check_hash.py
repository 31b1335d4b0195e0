from cryptography.hazmat.primitives import hashes

from hbv_model import consts as cs
from hbv_model import field as fd
from hbv_model import hash_to_curve as h2c
from hbv_model import sha256 as sha
from hbv_model.curve import E2
from hbv_model.field import P

TABLE = cs.derive()


def _library_sha256(data):
    digest = hashes.Hash(hashes.SHA256())
    digest.update(data)
    return digest.finalize()


def _random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def _random_u(rng):
    return (rng.randrange(P), rng.randrange(P))


def test_sha256_against_library(rng):
    lengths = list(range(0, 130)) + [rng.randrange(4200) for _ in range(8)]
    for length in lengths:
        data = _random_bytes(rng, length)
        assert sha.sha256(data) == _library_sha256(data)
        assert len(sha.blocks(data)) == sha.block_count(length)


def test_zero_pad_midstate(rng):
    data = _random_bytes(rng, 50)
    state = sha.ZERO_PAD_MIDSTATE
    for block in sha.blocks(bytes(64) + data)[1:]:
        state = sha.compress(state, block)
    assert b"".join(word.to_bytes(4, "big") for word in state) == _library_sha256(bytes(64) + data)


def test_expand_message_xmd_against_library(rng):
    for _ in range(24):
        msg = _random_bytes(rng, rng.choice([0, 1, 32, 55, 56, 64, 119, rng.randrange(4097)]))
        dst = _random_bytes(rng, rng.choice([1, 43, 64, 255, rng.randrange(1, 256)]))
        length = rng.choice([256, 32, 33, 96, rng.randrange(1, 512)])
        assert h2c.expand_message_xmd(msg, dst, length) == h2c.expand_message_xmd(msg, dst, length, _library_sha256)
        assert len(h2c.expand_message_xmd(msg, dst, length)) == length


def test_xmd_block_count(rng):
    counted = []

    def counting_sha256(data):
        counted.append(sha.block_count(len(data)))
        return sha.sha256(data)

    for msg_len, dst_len in ((0, 1), (32, 43), (55, 8), (4096, 255), (rng.randrange(4097), rng.randrange(1, 256))):
        counted.clear()
        h2c.expand_message_xmd(bytes(msg_len), bytes(dst_len), 256, counting_sha256)
        assert sum(counted) == h2c.xmd_block_count(msg_len, dst_len)


def test_hash_to_field_slots(rng):
    msg = _random_bytes(rng, 32)
    dst = _random_bytes(rng, 20)
    uniform = h2c.expand_message_xmd(msg, dst, 256)
    words = h2c.load_buffer_words(uniform)
    assert all(word < (1 << 256) for word in words)
    u0, u1 = h2c.hash_to_field(msg, dst)
    assert u0[0] == int.from_bytes(uniform[0:64], "big") % P
    assert u0[1] == int.from_bytes(uniform[64:128], "big") % P
    assert u1[1] == int.from_bytes(uniform[192:256], "big") % P
    # The hardware reduces hi * 2^256 + lo as two products with 2^256 R^2 and R^2.
    for k in range(4):
        hi, lo = words[2 * k], words[2 * k + 1]
        r2 = pow(2, 768, P)
        mont = (hi * (pow(2, 256, P) * r2) + lo * r2) * pow(2, -384, P) % P
        assert fd.from_mont(mont) == (u0 + u1)[k]
    u = _random_u(rng)
    assert h2c.field_elements_from_words(h2c.words_for_u(u) + h2c.words_for_u(u))[0] == u


def test_sswu_matches_reference(rng):
    for _ in range(24):
        u = _random_u(rng)
        point = h2c.map_to_curve_sswu(u, TABLE)
        assert point == h2c.map_to_curve_reference(u, TABLE)
        assert TABLE.curve.on_curve(point)
        assert fd.f2_sgn0(point[1]) == fd.f2_sgn0(u)


def test_sswu_exceptional_case(rng):
    solutions = h2c.exceptional_u_values(TABLE)
    assert solutions == [fd.F2_ZERO]
    for u in solutions:
        trace = {}
        point = h2c.map_to_curve_sswu(u, TABLE, trace)
        assert trace["exceptional"]
        assert point == h2c.map_to_curve_reference(u, TABLE)
        assert TABLE.curve.on_curve(point)
        assert point[0] == fd.f2_div(TABLE.b, fd.f2_mul(TABLE.z, TABLE.a)) or not trace["gx1_square"]
    # A table with a square Z has further solutions, and the solver finds them.
    square_z = cs.LoadedConstants(a=TABLE.a, b=TABLE.b, z=fd.f2(4), xnum=TABLE.xnum, xden=TABLE.xden,
                                  ynum=TABLE.ynum, yden=TABLE.yden)
    for u in h2c.exceptional_u_values(square_z)[1:]:
        zu2 = fd.f2_mul(square_z.z, fd.f2_sqr(u))
        assert fd.f2_is_zero(fd.f2_add(fd.f2_sqr(zu2), zu2))


def test_sgn0_mismatch_values(rng):
    rows = h2c.sgn0_mismatch_u_values(8, rng.randrange(1 << 30), TABLE)
    assert len(rows) == 8
    for u, u_differs, y_differs in rows:
        assert u_differs != y_differs
        assert u_differs == (fd.f2_sgn0(u) != fd.f2_sgn0(fd.f2_to_mont(u)))
        # With the Montgomery-form sign the map would return the negated point.
        point = h2c.map_to_curve_sswu(u, TABLE)
        assert fd.f2_sgn0(fd.f2_to_mont(u)) != fd.f2_sgn0(fd.f2_to_mont(point[1]))
    assert any(u[0] == 0 for u, _, _ in rows)


def test_hash_outputs_in_g2(rng):
    for _ in range(6):
        msg = _random_bytes(rng, rng.choice([0, 32, 100]))
        dst = _random_bytes(rng, rng.choice([1, 43]))
        point = h2c.hash_to_g2(msg, dst, TABLE)
        assert E2.on_curve(point) and E2.in_subgroup(point)


def test_map_pair_corners(rng):
    u = _random_u(rng)
    zero = fd.F2_ZERO
    for u0, u1 in ((u, u), (u, fd.f2_neg(u)), (zero, zero), (zero, u)):
        total = h2c.map_pair_to_e2(u0, u1, TABLE)
        assert E2.on_curve(total)
    assert h2c.map_pair_to_e2(u, fd.f2_neg(u), TABLE) is None
