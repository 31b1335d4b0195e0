#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import encoding as model  # noqa: E402

P = 0x1A0111EA397FE69A4B1BA7B6434BACD764774B84F38512BF6730D2A0F6B0F6241EABFFFEB153FFFFB9FEFFFFFFFFAAAB
G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED, PAIR_RECORD = range(4)
SIZE = {G1_COMPRESSED: 48, G1_AFFINE: 96, G2_COMPRESSED: 96, PAIR_RECORD: 32}
OK, BAD_FLAGS, X_OUT_OF_RANGE, INFINITY, BAD_LENGTH = 0, 2, 3, 6, 7
FLAG_C, FLAG_I, FLAG_S = 0x80, 0x40, 0x20
MSG_MAX = 4096
MEMORY_BYTES = 1 << 18
MODE_NORMAL, MODE_FLUSH, MODE_ERROR = 0, 1, 2


def next_slot(slot):
    return 8 if slot == 15 else slot + 1


def model_status(enc, data):
    parse = {G1_COMPRESSED: model.parse_g1_compressed, G1_AFFINE: model.parse_g1_uncompressed,
             G2_COMPRESSED: model.parse_g2_compressed}[enc]
    try:
        return OK if parse(bytes(data)) is not None else model.Status.INFINITY
    except model.DecodeError as error:
        return error.status


def check(enc, data):
    # The status comes from the reference model. The byte that decides it and the coordinates
    # accepted before it are found here, and the status found on the way must agree.
    if enc == PAIR_RECORD:
        return check_bytes(enc, data)
    status, offset, coords = check_bytes(enc, data)
    expected = model_status(enc, data)
    if status != expected:
        raise SystemExit(f"byte walk gives status {status}, model {expected}: {data.hex()}")
    return expected, offset, coords


def check_bytes(enc, data):
    if enc == PAIR_RECORD:
        if int.from_bytes(data[16:18], "little") > MSG_MAX:
            return BAD_LENGTH, 17, []
        return OK, None, [(int.from_bytes(data, "little"), 0, 0)]
    compressed = enc != G1_AFFINE
    c_bit, i_bit, s_bit = bool(data[0] & FLAG_C), bool(data[0] & FLAG_I), bool(data[0] & FLAG_S)
    if c_bit != compressed or (not compressed and s_bit):
        return BAD_FLAGS, 0, []
    if i_bit:
        if s_bit or data[0] & 0x1F:
            return BAD_FLAGS, 0, []
        for offset in range(1, len(data)):
            if data[offset]:
                return BAD_FLAGS, offset, [(0, 0, 1)] * (offset // 48)
        return INFINITY, len(data) - 1, [(0, 0, 1)] * (len(data) // 48 - 1)
    body = bytearray(data)
    body[0] &= 0x1F
    p_bytes = P.to_bytes(48, "big")
    coords = []
    for k in range(len(data) // 48):
        part = body[48 * k:48 * k + 48]
        for i in range(48):
            if part[i] != p_bytes[i]:
                if part[i] > p_bytes[i]:
                    return X_OUT_OF_RANGE, 48 * k + i, coords
                break
        else:
            return X_OUT_OF_RANGE, 48 * k + 47, coords
        coords.append((int.from_bytes(part, "big"), int(s_bit), 0))
    return OK, None, coords


def encode(enc, flags, values):
    data = bytearray(b"".join(v.to_bytes(48, "big") for v in values))
    data[0] |= flags
    return bytes(data)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    def coord():
        return rng.randrange(P)

    def good(enc):
        if enc == PAIR_RECORD:
            rec = bytearray(rng.randbytes(32))
            rec[16:18] = rng.randrange(MSG_MAX + 1).to_bytes(2, "little")
            return bytes(rec)
        if enc == G1_COMPRESSED:
            return encode(enc, FLAG_C | rng.choice([0, FLAG_S]), [coord()])
        if enc == G1_AFFINE:
            return encode(enc, 0, [coord(), coord()])
        return encode(enc, FLAG_C | rng.choice([0, FLAG_S]), [coord(), coord()])

    commands = []  # (enc, pass2, encodings, mode, param)

    def single(enc, data):
        commands.append((enc, rng.randrange(2), [data], MODE_NORMAL, 0))

    # flag combinations
    for enc in (G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED):
        words = SIZE[enc] // 48
        for flags in range(8):
            values = [0] * words if flags & 2 else [coord() for _ in range(words)]
            single(enc, encode(enc, flags << 5, values))

    # coordinates at and around p
    top = (1 << 381) - 1
    for x in (P, P - 1, P + 1, top, 0):
        single(G1_COMPRESSED, encode(G1_COMPRESSED, FLAG_C, [x]))
        single(G1_AFFINE, encode(G1_AFFINE, 0, [x, coord()]))
        single(G1_AFFINE, encode(G1_AFFINE, 0, [coord(), x]))
        single(G2_COMPRESSED, encode(G2_COMPRESSED, FLAG_C | FLAG_S, [x, coord()]))
        single(G2_COMPRESSED, encode(G2_COMPRESSED, FLAG_C, [coord(), x]))
    single(G2_COMPRESSED, encode(G2_COMPRESSED, FLAG_C, [P + 1, P]))
    single(G2_COMPRESSED, encode(G2_COMPRESSED, FLAG_C, [P - 1, P - 1]))

    # canonical and non-canonical infinity
    for enc, flags in ((G1_COMPRESSED, FLAG_C | FLAG_I), (G1_AFFINE, FLAG_I),
                       (G2_COMPRESSED, FLAG_C | FLAG_I)):
        size = SIZE[enc]
        infinity = bytes([flags]) + bytes(size - 1)
        for pass2 in (0, 1):
            commands.append((enc, pass2, [infinity], MODE_NORMAL, 0))
            encodings = [good(enc) for _ in range(rng.randrange(2, 20))]
            encodings.insert(rng.randrange(1, len(encodings)), infinity)
            commands.append((enc, pass2, encodings, MODE_NORMAL, 0))
        for position in (0, 1, 15, 16, 47, 48, size - 1, rng.randrange(1, size)):
            data = bytearray([flags]) + bytearray(size - 1)
            if position == 0:
                data[0] |= 1 << rng.randrange(5)
            else:
                data[position % size] = 1 << rng.randrange(8)
            single(enc, bytes(data))

    # record lengths
    for length in (0, 1, 4096, 4097, 5000, 0xFFFF):
        rec = bytearray(rng.randbytes(32))
        rec[16:18] = length.to_bytes(2, "little")
        single(PAIR_RECORD, bytes(rec))

    # long commands, some with one bad encoding
    for _ in range(60):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED, PAIR_RECORD])
        count = rng.choice([rng.randrange(1, 9), rng.randrange(1, 129)])
        encodings = [good(enc) for _ in range(count)]
        if rng.randrange(3) == 0:
            bad = rng.randrange(count)
            data = bytearray(encodings[bad])
            if enc == PAIR_RECORD:
                data[16:18] = rng.randrange(MSG_MAX + 1, 1 << 16).to_bytes(2, "little")
            elif rng.randrange(2):
                data[0] ^= rng.choice([FLAG_C, FLAG_I, FLAG_S])
            else:
                k = rng.randrange(len(data) // 48)
                data[48 * k:48 * k + 48] = (P + rng.randrange(0, 4)).to_bytes(48, "big")
                if k == 0:
                    data[0] |= encodings[bad][0] & 0xE0
            encodings[bad] = bytes(data)
        commands.append((enc, rng.randrange(2), encodings, MODE_NORMAL, 0))

    # flushes in mid-command
    for _ in range(6):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED])
        encodings = [good(enc) for _ in range(rng.randrange(32, 129))]
        commands.append((enc, rng.randrange(2), encodings, MODE_FLUSH, rng.randrange(10, 600)))

    # bus errors from a given beat on
    for _ in range(6):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED, PAIR_RECORD])
        encodings = [good(enc) for _ in range(rng.randrange(4, 64))]
        commands.append((enc, rng.randrange(2), encodings, MODE_ERROR, rng.randrange(0, 12)))

    rng.shuffle(commands)

    memory = bytearray(rng.randbytes(MEMORY_BYTES))
    address = 0x100
    lines = []
    for enc, pass2, encodings, mode, param in commands:
        stream = b"".join(encodings)
        address += rng.randrange(0, 200)
        if address + len(stream) > MEMORY_BYTES:
            address = rng.randrange(0, 64)
        memory[address:address + len(stream)] = stream
        first_slot = rng.randrange(8, 16)
        slot = first_slot
        status, fail_offset, writes = OK, -1, []
        for index, data in enumerate(encodings):
            st, offset, coords = check(enc, data)
            # A coordinate accepted ahead of the failing one may or may not reach the load buffer.
            required = int(st == OK)
            if enc == G2_COMPRESSED:
                targets = [next_slot(slot), slot]
                slot = next_slot(next_slot(slot))
            else:
                targets = []
                for _ in range(max(1, SIZE[enc] // 48)):
                    targets.append(slot)
                    slot = next_slot(slot)
            for target, c in zip(targets, coords):
                writes.append((target,) + c + (required,))
            if st != OK:
                status, fail_offset = st, SIZE[enc] * index + offset
                break
        if not pass2:
            writes = []
        head = (f"{enc} {pass2} {len(encodings)} {first_slot} {address:x} {mode} {param} "
                f"{status} {fail_offset} {len(writes)}")
        lines.append(head)
        lines.extend(f"{target} {sign} {inf} {required} {value:096x}"
                     for target, value, sign, inf, required in writes)
        address += len(stream)

    with open(args.out / "commands.txt", "w") as f:
        f.write(f"{len(commands)}\n" + "\n".join(lines) + "\n")

    # result encoder: four canonical words and the 192 bytes expected at out_addr
    with open(args.out / "outs.txt", "w") as f:
        f.write("24\n")
        for _ in range(24):
            values = [rng.randrange(P) for _ in range(4)]
            if rng.randrange(4) == 0:
                values[rng.randrange(4)] = P - 1
            expected = b"".join(v.to_bytes(48, "big") for v in values)
            words = " ".join(f"{v:096x}" for v in values)
            f.write(f"{rng.randrange(1 << 40):x} {int(rng.randrange(5) == 0)} {words} "
                    f"{expected.hex()}\n")

    with open(args.out / "mem.hex", "w") as f:
        f.write("\n".join(f"{b:02x}" for b in memory) + "\n")


if __name__ == "__main__":
    main()
