#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import consts as cs  # noqa: E402
from hbv_model import consts_g1 as cg  # noqa: E402
from hbv_model import field as fd  # noqa: E402
from hbv_model import encoding as enc  # noqa: E402
from hbv_model import hash_to_curve as h2c  # noqa: E402
from hbv_model import hash_to_g1 as h1  # noqa: E402
from hbv_model.vectors_g1 import map_vectors_g1  # noqa: E402
from hbv_model.curve import E2, G1, G1_GEN, g2_clear_cofactor, g2_subgroup_by_psi  # noqa: E402
from hbv_model.field import P, R_ORDER, X_PARAM  # noqa: E402

RECORD_WORDS = 32
G1_RECORD_WORDS = 16
SIG_WORDS = 16
KEY_WORDS = 8
RUN_G2 = 1
DST = b"HODDER-BLS-V01-CS02-with-BLS12381G2_XMD:SHA-256_SSWU_RO_"
DST_G1 = b"BLS_SIG_BLS12381G1_XMD:SHA-256_SSWU_RO_NUL_"
G1_OPPOSITE = 1 << 2


def read_loaded_table(path):
    table = {}
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        index, value = line.split()
        table[int(index)] = int(value, 16)
    return table


def affine_words(point):
    """Montgomery x0, x1, y0, y1 and the infinity bit."""
    if point is None:
        return [0, 0, 0, 0], 1
    (x0, x1), (y0, y1) = point
    return [fd.to_mont(v) for v in (x0, x1, y0, y1)], 0


def record(words, table, full_hash):
    u0, u1 = h2c.field_elements_from_words(words)
    q0 = table.iso_map(h2c.map_to_curve_sswu(u0, table))
    q1 = table.iso_map(h2c.map_to_curve_sswu(u1, table))
    total = E2.add(q0, q1)
    assert total == h2c.map_pair_to_e2(u0, u1, table)
    flags = RUN_G2 if full_hash else 0
    body = []
    for bit, point in enumerate((q0, q1, total)):
        coords, infinity = affine_words(point)
        flags |= infinity << (bit + 1)
        body += coords
    out = [0, 0, 0, 0]
    pair_q = [0, 0, 0, 0]
    if full_hash:
        cleared = g2_clear_cofactor(total)
        encoded = enc.g2_uncompressed(cleared)
        out = [int.from_bytes(encoded[48 * k:48 * (k + 1)], "big") for k in range(4)]
        pair_q, _ = affine_words(cleared)
    rec = list(words) + [flags] + body + out + pair_q
    return rec + [0] * (RECORD_WORDS - len(rec))


# KERNEL OF THE ISOGENY
# The testbench injects x' = kernel x, x denominator 1 and y' into the first map just before
# the isogeny. The first image is then infinity, and the sum is the second map's point.
def kernel_record(words, table, rng):
    half = pow(2, -1, P)
    kernel_x = fd.f2_mul_fp(table.xden[1], P - half)
    assert fd.f2_is_zero(cs.poly_eval(table.xden + [fd.F2_ONE], kernel_x))
    assert fd.f2_is_zero(cs.poly_eval(table.yden + [fd.F2_ONE], kernel_x))
    y = (rng.randrange(P), rng.randrange(P))
    assert table.iso_map((kernel_x, y)) is None
    _, u1 = h2c.field_elements_from_words(words)
    q1 = table.iso_map(h2c.map_to_curve_sswu(u1, table))
    total = E2.add(None, q1)
    flags = RUN_G2 | 1 << 1
    body = [0, 0, 0, 0]
    for bit, point in enumerate((q1, total)):
        coords, infinity = affine_words(point)
        flags |= infinity << (bit + 2)
        body += coords
    encoded = enc.g2_uncompressed(g2_clear_cofactor(total))
    out = [int.from_bytes(encoded[48 * k:48 * (k + 1)], "big") for k in range(4)]
    injected = [fd.to_mont(v) for v in (kernel_x[0], kernel_x[1], y[0], y[1])]
    rec = list(words) + [flags] + body + out + injected
    return rec + [0] * (RECORD_WORDS - len(rec))


def signature_record(x, sign, infinity=False):
    """Raw x, side bits, then the expected screen, decompression and subgroup results."""
    flags = int(sign) | int(infinity) << 1
    rhs = E2.rhs(x)
    residue = infinity or fd.f2_is_square(rhs)
    y = (0, 0)
    if infinity:
        decomp = enc.Status.INFINITY
    else:
        try:
            point = enc.decompress_g2((x, sign))
            decomp = enc.Status.OK
            y = point[1]
        except enc.DecodeError as error:
            decomp = error.status
    subgroup = enc.Status.OK
    if decomp == enc.Status.OK and not (E2.in_subgroup((x, y)) and g2_subgroup_by_psi((x, y))):
        subgroup = enc.Status.NOT_IN_SUBGROUP
    rec = [x[0], x[1], flags, int(not residue), decomp, subgroup]
    rec += [fd.to_mont(v) for v in (x[0], x[1], y[0], y[1])]
    ladder = E2.mul((x, y), X_PARAM) if decomp == enc.Status.OK else None
    coords, infinity = affine_words(ladder)
    rec += coords + [infinity]
    return rec + [0] * (SIG_WORDS - len(rec))


def signature_cases(rng, table):
    rows = []

    # points of G2 with both sign bits
    for message in (b"sig0", b"sig1", b"sig2"):
        x, y = h2c.hash_to_g2(message, DST, table)
        rows.append((f"G2 point, sign {fd.f2_lex_largest(y)}", x, fd.f2_lex_largest(y)))
        rows.append((f"G2 point, sign {not fd.f2_lex_largest(y)}", x, not fd.f2_lex_largest(y)))

    # on the curve with y.c1 = 0, and with alpha = -1 in the square root
    for name, make_rhs in (("y.c1 zero", lambda r: (r * r % P, 0)), ("rhs in Fp, not a square there", None)):
        while True:
            r = rng.randrange(1, P)
            if make_rhs is None:
                if fd.fp_is_square(r):
                    continue
                rhs = (r, 0)
            else:
                rhs = make_rhs(r)
            x = cs.f2_cube_root(fd.f2_sub(rhs, E2.b))
            if x is not None:
                break
        rows.append((name, x, bool(rng.randrange(2))))
        rows.append((name, x, not rows[-1][2]))

    # order 13: the ladder for |x| passes through infinity after its prefix 0b1101
    h2 = (X_PARAM**8 - 4 * X_PARAM**7 + 5 * X_PARAM**6 - 4 * X_PARAM**4 + 6 * X_PARAM**3
          - 4 * X_PARAM**2 - 4 * X_PARAM + 13) // 9
    while True:
        x = (rng.randrange(P), rng.randrange(P))
        y = fd.f2_sqrt(E2.rhs(x))
        if y is None:
            continue
        # The 13-part of the group has exponent 13, so the cofactor of 13-torsion is n / 13^2.
        torsion = E2.mul((x, y), h2 * R_ORDER // 169)
        if torsion is not None and E2.mul(torsion, 13) is None:
            break
    rows.append(("order 13", torsion[0], fd.f2_lex_largest(torsion[1])))

    # x^3 + b not a square, and on the curve outside the subgroup
    need_square = [False, True, True]
    while need_square:
        x = (rng.randrange(P), rng.randrange(P))
        if fd.f2_is_square(E2.rhs(x)) == need_square[0]:
            name = "on curve, outside G2" if need_square[0] else "x^3 + b not a square"
            rows.append((name, x, bool(rng.randrange(2))))
            need_square.pop(0)

    records = [signature_record(x, sign) for _, x, sign in rows]
    names = [name for name, _, _ in rows]
    records.append(signature_record((0, 0), False, infinity=True))
    names.append("infinity")
    return records, names


def key_record(data):
    """Raw x, y and infinity bit of a trusted affine key, its status and its Montgomery P."""
    infinity = bool(data[0] & enc.FLAG_I)
    body = bytearray(data)
    body[0] &= 0x1F
    x, y = (int.from_bytes(body[48 * k:48 * (k + 1)], "big") for k in range(2))
    try:
        point = enc.decode_g1_key(bytes(data), True)
        status = enc.Status.OK
        words = [fd.to_mont(v) for v in point]
    except enc.DecodeError as error:
        status = error.status
        words = [0, 0]
    rec = [x, y, int(infinity), status] + words
    return rec + [0] * (KEY_WORDS - len(rec))


def key_cases(rng):
    rows = []
    for k in (1, 2, rng.randrange(1, 2**64)):
        rows.append((f"[{k}]g1", enc.g1_uncompressed(G1.mul(G1_GEN, k))))
    while True:
        x = rng.randrange(P)
        y = fd.fp_sqrt(G1.rhs(x))
        if y is not None and not G1.in_subgroup((x, y)):
            break
    rows.append(("on the curve, outside G1", enc.g1_uncompressed((x, y))))
    x, y = rng.randrange(P), rng.randrange(P)
    assert not G1.on_curve((x, y))
    rows.append(("off the curve", enc.g1_uncompressed((x, y))))
    rows.append(("y off by one", enc.g1_uncompressed((G1_GEN[0], (G1_GEN[1] + 1) % P))))
    rows.append(("infinity", enc.g1_uncompressed(None)))
    return [key_record(data) for _, data in rows], [name for name, _ in rows]


# HASH TO G1
# Record: four load-buffer words, flags (bit 0 and 1: image 0 or 1 is the identity, bit 2: the
# images are opposite), then the Montgomery x and y of each image.
def g1_record(words, table):
    u0, u1 = h1.field_elements_from_words(words)
    points = h1.map_pair_g1(u0, u1, table)
    flags = 0
    body = []
    for bit, image in enumerate((points["iso0"], points["iso1"])):
        if image is None:
            flags |= 1 << bit
            body += [0, 0]
        else:
            body += [fd.to_mont(v) for v in image]
    if points["iso0"] is not None and points["iso1"] == G1.neg(points["iso0"]):
        flags |= G1_OPPOSITE
    rec = list(words) + [flags] + body
    return rec + [0] * (G1_RECORD_WORDS - len(rec))


def g1_sign_kept(u, table):
    """True when the map keeps the square root it found, False when sgn0 negates it."""
    trace = {}
    h1.map_to_curve_g1(u, table, trace)
    values = {label: value for label, _, value in trace["steps"]}
    return values["22"] == values["24"]


def g1_parity_differs(value):
    return fd.to_mont(value) & 1 != value & 1


def g1_cases(rng, table, seed):
    rows = list(map_vectors_g1(seed, table))

    def words(u0, u1):
        return h1.words_for_u(u0) + h1.words_for_u(u1)

    # sgn0 keeps or negates y on both maps, and parity of the Montgomery form misleads
    wanted = {"sgn0_kept": True, "sgn0_negated": False}
    for name, kept in wanted.items():
        found = []
        while len(found) < 2:
            u = rng.randrange(P)
            if g1_sign_kept(u, table) == kept:
                found.append(u)
        rows.append((name, words(*found)))
    found = []
    while len(found) < 2:
        u = rng.randrange(P)
        if g1_parity_differs(u) and g1_parity_differs(h1.map_to_curve_g1(u, table)[1]):
            found.append(u)
    rows.append(("sgn0_montgomery_parity", words(*found)))

    # expansions of messages, as hbv_xmd leaves them
    for message in (b"", b"abc", bytes(rng.randrange(256) for _ in range(32))):
        uniform = h2c.expand_message_xmd(message, DST_G1, h1.UNIFORM_BYTES)
        message_words = h1.load_buffer_words(uniform)
        assert h1.field_elements_from_words(message_words) == h1.hash_to_field_g1(message, DST_G1)
        rows.append((f"hash_of_{len(message)}_bytes", message_words))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Writes the map unit test cases with expected values from the reference model.")
    parser.add_argument("--consts", type=Path, default=REPO / "dv" / "tests" / "cases" / "loaded_consts.hex")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    loaded = read_loaded_table(args.consts)
    table = cs.LoadedConstants.from_entries(loaded)

    def rand_u():
        return (rng.randrange(P), rng.randrange(P))

    def classify(u):
        trace = {}
        h2c.map_to_curve_sswu(u, table, trace)
        return trace

    cases = []  # (name, u0, u1) or (name, message)

    # exceptional case: every u with tv2 = 0, u = 0 among them
    for u in h2c.exceptional_u_values(table):
        cases.append(("exceptional u0", u, rand_u()))
        cases.append(("exceptional u1", rand_u(), u))
    cases.append(("both zero", fd.F2_ZERO, fd.F2_ZERO))
    cases.append(("equal inputs", (5, 7), (5, 7)))
    opposite = rand_u()
    cases.append(("opposite inputs", opposite, fd.f2_neg(opposite)))

    # both squareness branches on each map
    wanted = {(True, False), (False, True), (True, True), (False, False)}
    while wanted:
        u0, u1 = rand_u(), rand_u()
        key = (classify(u0)["gx1_square"], classify(u1)["gx1_square"])
        if key in wanted:
            wanted.discard(key)
            cases.append((f"gx1 square {key}", u0, u1))

    # sgn0 where Montgomery and canonical parity differ, u0 = 0 among them
    mismatches = h2c.sgn0_mismatch_u_values(8, seed=args.seed, table=table)
    for k in range(0, len(mismatches), 2):
        cases.append(("sgn0 form", mismatches[k][0], mismatches[k + 1][0]))
    cases.append(("sgn0 zero real half", (0, rng.randrange(P)), (0, rng.randrange(P))))

    for _ in range(2):
        cases.append(("random", rand_u(), rand_u()))

    records = []
    names = []
    for name, u0, u1 in cases:
        records.append(record(h2c.words_for_u(u0) + h2c.words_for_u(u1), table, False))
        names.append(name)

    # full hashes through the g2 unit
    for message in (b"", b"abc", bytes(rng.randrange(256) for _ in range(32))):
        uniform = h2c.expand_message_xmd(message, DST, h2c.UNIFORM_BYTES)
        words = h2c.load_buffer_words(uniform)
        records.append(record(words, table, True))
        names.append(f"hash of {len(message)} bytes")
        encoded = enc.g2_uncompressed(h2c.hash_to_g2(message, DST, table))
        assert b"".join(word.to_bytes(48, "big") for word in records[-1][21:25]) == encoded

    sig_records, sig_names = signature_cases(rng, table)
    with (args.out / "sigs.hex").open("w") as handle:
        for rec in sig_records:
            handle.write("\n".join(f"{word:096x}" for word in rec) + "\n")
    (args.out / "sig_names.txt").write_text("\n".join(sig_names) + "\n")

    key_records, key_names = key_cases(rng)
    with (args.out / "keys.hex").open("w") as handle:
        for rec in key_records:
            handle.write("\n".join(f"{word:096x}" for word in rec) + "\n")
    (args.out / "key_names.txt").write_text("\n".join(key_names) + "\n")

    # P = -g1 of the signature pair, Montgomery form
    minus_g1 = G1.neg(G1_GEN)
    (args.out / "minus_g1.hex").write_text("".join(f"{fd.to_mont(v):096x}\n" for v in minus_g1))

    with (args.out / "cases.hex").open("w") as handle:
        for rec in records:
            handle.write("\n".join(f"{word:096x}" for word in rec) + "\n")
    (args.out / "case_names.txt").write_text("\n".join(names) + "\n")
    with (args.out / "consts.hex").open("w") as handle:
        for index in range(cs.NUM_CONSTS):
            handle.write(f"{loaded.get(index, 0):096x}\n")
    # Its own generator leaves the other cases as they were.
    kernel_rng = random.Random(f"kernel {args.seed}")
    kernel_words = h2c.words_for_u((kernel_rng.randrange(P), kernel_rng.randrange(P)))
    kernel_words += h2c.words_for_u((kernel_rng.randrange(P), kernel_rng.randrange(P)))
    with (args.out / "kernel.hex").open("w") as handle:
        rec = kernel_record(kernel_words, table, kernel_rng)
        handle.write("\n".join(f"{word:096x}" for word in rec) + "\n")

    # The model derives the G1 table with its kernel, and it must be the one loaded.
    table_g1 = cg.derive()
    assert all(loaded[index] == value for index, value in table_g1.entries().items())
    g1_rng = random.Random(f"g1 {args.seed}")
    g1_rows = g1_cases(g1_rng, table_g1, args.seed)
    with (args.out / "g1_cases.hex").open("w") as handle:
        for _, words in g1_rows:
            handle.write("\n".join(f"{word:096x}" for word in g1_record(words, table_g1)) + "\n")
    (args.out / "g1_names.txt").write_text("\n".join(name for name, _ in g1_rows) + "\n")

    print(f"{len(records)} hash cases, {len(sig_records)} signature cases, {len(key_records)} key cases "
          f"and {len(g1_rows)} G1 map cases written to {args.out}")


if __name__ == "__main__":
    main()
