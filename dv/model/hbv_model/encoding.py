import functools

from . import field as fd
from .curve import E2, G1, g1_subgroup_by_sigma, g2_subgroup_by_psi
from .field import P


class Status:
    OK = 0
    INVALID = 1
    BAD_FLAGS = 2
    X_OUT_OF_RANGE = 3
    NOT_ON_CURVE = 4
    NOT_IN_SUBGROUP = 5
    INFINITY = 6
    BAD_LENGTH = 7
    BAD_DST = 8
    BUS_ERROR = 9
    ABORTED = 10
    NO_CONSTANTS = 11
    NO_SEED = 12

    NAMES = {
        0: "OK", 1: "INVALID", 2: "BAD_FLAGS", 3: "X_OUT_OF_RANGE", 4: "NOT_ON_CURVE",
        5: "NOT_IN_SUBGROUP", 6: "INFINITY", 7: "BAD_LENGTH", 8: "BAD_DST", 9: "BUS_ERROR",
        10: "ABORTED", 11: "NO_CONSTANTS", 12: "NO_SEED",
    }


class DecodeError(Exception):
    def __init__(self, status, reason=""):
        super().__init__(f"{Status.NAMES[status]}: {reason}")
        self.status = status


FLAG_C = 0x80
FLAG_I = 0x40
FLAG_S = 0x20
FLAG_MASK = 0xE0

# ENCODE

def _be(value, length=48):
    return value.to_bytes(length, "big")


def g1_compress(point):
    if point is None:
        return bytes([FLAG_C | FLAG_I]) + bytes(47)
    x, y = point
    out = bytearray(_be(x))
    out[0] |= FLAG_C | (FLAG_S if y > fd.HALF_P else 0)
    return bytes(out)


def g1_uncompressed(point):
    if point is None:
        return bytes([FLAG_I]) + bytes(95)
    return _be(point[0]) + _be(point[1])


def g2_compress(point):
    if point is None:
        return bytes([FLAG_C | FLAG_I]) + bytes(95)
    x, y = point
    out = bytearray(_be(x[1]) + _be(x[0]))
    out[0] |= FLAG_C | (FLAG_S if fd.f2_lex_largest(y) else 0)
    return bytes(out)


def g2_uncompressed(point):
    if point is None:
        return bytes([FLAG_I]) + bytes(191)
    x, y = point
    return _be(x[1]) + _be(x[0]) + _be(y[1]) + _be(y[0])

# BYTE-LEVEL CHECKS

def _check_flags(data, compressed):
    """Flag and canonical-infinity rules. Returns (is_infinity, sign)."""
    flags = data[0] & FLAG_MASK
    c_bit = bool(flags & FLAG_C)
    i_bit = bool(flags & FLAG_I)
    s_bit = bool(flags & FLAG_S)
    if c_bit != compressed:
        raise DecodeError(Status.BAD_FLAGS, "compression bit does not match the format")
    if not compressed and s_bit:
        raise DecodeError(Status.BAD_FLAGS, "sign bit set in an affine encoding")
    if i_bit:
        if s_bit or data[0] & 0x1F or any(data[1:]):
            raise DecodeError(Status.BAD_FLAGS, "infinity with nonzero bits")
        return True, False
    return False, s_bit


def _coordinates(data, count):
    body = bytearray(data)
    body[0] &= 0x1F
    values = []
    for k in range(count):
        value = int.from_bytes(body[48 * k:48 * (k + 1)], "big")
        if value >= P:
            raise DecodeError(Status.X_OUT_OF_RANGE, f"coordinate {k} is not below p")
        values.append(value)
    return values


def parse_g1_compressed(data):
    """Byte-level parse. Returns None for infinity or (x, sign)."""
    assert len(data) == 48
    infinity, sign = _check_flags(data, True)
    if infinity:
        return None
    (x,) = _coordinates(data, 1)
    return (x, sign)


def parse_g1_uncompressed(data):
    assert len(data) == 96
    infinity, _ = _check_flags(data, False)
    if infinity:
        return None
    x, y = _coordinates(data, 2)
    return (x, y)


def parse_g2_compressed(data):
    assert len(data) == 96
    infinity, sign = _check_flags(data, True)
    if infinity:
        return None
    x1, x0 = _coordinates(data, 2)
    return ((x0, x1), sign)

# FIELD-LEVEL CHECKS

def decompress_g1(parsed):
    x, sign = parsed
    y = fd.fp_sqrt(G1.rhs(x))
    if y is None:
        raise DecodeError(Status.NOT_ON_CURVE, "x^3 + 4 is not a square")
    if (y > fd.HALF_P) != sign:
        y = -y % P
    return (x, y)


def decompress_g2(parsed):
    x, sign = parsed
    y = fd.f2_sqrt(E2.rhs(x))
    if y is None:
        raise DecodeError(Status.NOT_ON_CURVE, "x^3 + 4(1+i) is not a square")
    if fd.f2_lex_largest(y) != sign:
        y = fd.f2_neg(y)
    return (x, y)


@functools.lru_cache(maxsize=1024)
def decode_g1_key(data, trusted_affine):
    """A public key as a checking job sees it. Infinity is rejected."""
    if trusted_affine:
        point = parse_g1_uncompressed(data)
        if point is None:
            raise DecodeError(Status.INFINITY, "key is the point at infinity")
        if not G1.on_curve(point):
            raise DecodeError(Status.NOT_ON_CURVE, "affine key is not on the curve")
        return point
    parsed = parse_g1_compressed(data)
    if parsed is None:
        raise DecodeError(Status.INFINITY, "key is the point at infinity")
    point = decompress_g1(parsed)
    in_subgroup = g1_subgroup_by_sigma(point)
    assert in_subgroup == G1.in_subgroup(point)
    if not in_subgroup:
        raise DecodeError(Status.NOT_IN_SUBGROUP, "key is outside the order-r subgroup")
    return point


@functools.lru_cache(maxsize=256)
def decode_g2_signature(data):
    parsed = parse_g2_compressed(data)
    if parsed is None:
        raise DecodeError(Status.INFINITY, "signature is the point at infinity")
    point = decompress_g2(parsed)
    if not E2.in_subgroup(point):
        raise DecodeError(Status.NOT_IN_SUBGROUP, "signature is outside the order-r subgroup")
    assert g2_subgroup_by_psi(point)
    return point
