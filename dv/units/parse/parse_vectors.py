#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import encoding as model  # noqa: E402
from hbv_model.txn import MSG_MAX_BYTES, unpack_pair_record  # noqa: E402

P = 0x1A0111EA397FE69A4B1BA7B6434BACD764774B84F38512BF6730D2A0F6B0F6241EABFFFEB153FFFFB9FEFFFFFFFFAAAB
(G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED, PAIR_RECORD,
 BATCH_KEY, BATCH_SIG, BATCH_RECORD) = range(7)
RECORD_ENCS = (PAIR_RECORD, BATCH_KEY, BATCH_SIG, BATCH_RECORD)
BATCH_ENCS = (BATCH_KEY, BATCH_SIG, BATCH_RECORD)
SIZE = {G1_COMPRESSED: 48, G1_AFFINE: 96, G2_COMPRESSED: 96, PAIR_RECORD: 32}
OK, BAD_FLAGS, X_OUT_OF_RANGE, INFINITY, BAD_LENGTH = 0, 2, 3, 6, 7
FLAG_C, FLAG_I, FLAG_S = 0x80, 0x40, 0x20
MEMORY_BYTES = 1 << 21
MODE_NORMAL, MODE_FLUSH, MODE_ERROR, MODE_STALL = 0, 1, 2, 3
STALL_LAST, STALL_OTHER = 0, 1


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
    status, offset, coords = check_bytes(enc, data)
    expected = model_status(enc, data)
    if status != expected:
        raise SystemExit(f"byte walk gives status {status}, model {expected}: {data.hex()}")
    return expected, offset, coords


def check_bytes(enc, data):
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


def slots_of(enc, slot):
    # Load-buffer slots of one encoding in the order of its coordinates, and the next free slot.
    if enc == G2_COMPRESSED:
        return [next_slot(slot), slot], next_slot(next_slot(slot))
    targets = []
    for _ in range(SIZE[enc] // 48):
        targets.append(slot)
        slot = next_slot(slot)
    return targets, slot


def encode(enc, flags, values):
    data = bytearray(b"".join(v.to_bytes(48, "big") for v in values))
    data[0] |= flags
    return bytes(data)


class Memory:
    def __init__(self, rng):
        self.rng = rng
        self.data = bytearray(rng.randbytes(MEMORY_BYTES))
        self.next = 0x100

    def place(self, blob, gap=200, line_end=None):
        # line_end: offset in the blob of a byte that must be the last of its 16-byte line
        self.next += self.rng.randrange(0, gap)
        if line_end is not None:
            self.next += (15 - self.next - line_end) % 16
        address = self.next
        if address + len(blob) > MEMORY_BYTES:
            raise SystemExit("test memory is full")
        self.data[address:address + len(blob)] = blob
        self.next += len(blob)
        return address


class Command:
    def __init__(self, enc, pass2, items, mode=MODE_NORMAL, param=0, key_affine=0):
        self.enc, self.pass2, self.items = enc, pass2, items
        self.mode, self.param, self.key_affine = mode, param, key_affine


class Record:
    def __init__(self, msg_addr, msg_len, reserved, key, shared=None, sig=None):
        self.msg_addr, self.msg_len, self.reserved = msg_addr, msg_len, reserved
        self.key, self.shared = key, shared  # shared: index of an earlier record with this key
        self.sig = sig  # signature of a batch record


def unpack_batch_record(data):
    key_addr, msg_addr, msg_len = unpack_pair_record(data)
    return key_addr, msg_addr, msg_len, int.from_bytes(data[24:32], "little")


def point_of(enc, key_affine):
    # Encoding that each record of a record command points to, None for records alone.
    if enc == BATCH_SIG:
        return G2_COMPRESSED
    if enc == BATCH_RECORD:
        return None
    return G1_AFFINE if key_affine else G1_COMPRESSED


def split_read(address, length):
    # A read that starts inside a 16-byte line is asked for in two parts, the rest of that line
    # and then the remainder.
    head = -address % 16
    if head == 0 or head >= length:
        return [(address, length)]
    return [(address, head), (address + head, length - head)]


def stall_offsets(command):
    """Offset of the deciding byte of a stall case in the stream, the records, the key or the
    signature of its last record, whichever holds it."""
    if command.enc not in RECORD_ENCS:
        for index, data in enumerate(command.items):
            st, offset, _ = check(command.enc, data)
            if st != OK:
                return {"stream": SIZE[command.enc] * index + offset}
        raise SystemExit("stall case without a fault")
    last = len(command.items) - 1
    item = command.items[last]
    if item.msg_len > MSG_MAX_BYTES:
        return {"records": 32 * last + 17}
    point_enc = point_of(command.enc, command.key_affine)
    data = item.sig if point_enc == G2_COMPRESSED else item.key
    st, offset, _ = check(point_enc, data)
    if st == OK or item.shared is not None:
        raise SystemExit("stall case without a fault of its own")
    return {"sig" if point_enc == G2_COMPRESSED else "key": offset}


def layout(command, memory, rng):
    """Places the command in memory and returns its expected reads, reports and writes."""
    # A stall case that must end its beat on the deciding byte has that byte placed last in its
    # 16-byte line, as the memory master's beats end there.
    stall = {}
    if command.mode == MODE_STALL and command.param == STALL_LAST:
        stall = stall_offsets(command)
    last = len(command.items) - 1
    # Batch signatures start at slot 8 as the job table places them, other commands anywhere.
    slot = 8 if command.enc == BATCH_SIG else rng.randrange(8, 16)
    first_slot = slot
    writes, records, reads = [], [], []
    status, fail_at = OK, -1
    if command.enc not in RECORD_ENCS:
        stream = b"".join(command.items)
        address = memory.place(stream, line_end=stall.get("stream"))
        segments = [(SIZE[command.enc] * k, address + SIZE[command.enc] * k, SIZE[command.enc],
                     k, True) for k in range(len(command.items))]
        for index, data in enumerate(command.items):
            st, offset, coords = check(command.enc, data)
            required = int(st == OK)
            targets, slot = slots_of(command.enc, slot)
            for target, c in zip(targets, coords):
                writes.append((target,) + c + (required, index))
            if st != OK:
                status, fail_at = st, SIZE[command.enc] * index + offset
                break
    else:
        point_enc = point_of(command.enc, command.key_affine)
        batch = command.enc in BATCH_ENCS
        address = memory.place(bytes(32 * len(command.items)), line_end=stall.get("records"))
        order = [k for k, item in enumerate(command.items) if item.shared is None]
        rng.shuffle(order)
        key_addr = {}
        for k in order:
            key_addr[k] = memory.place(command.items[k].key, gap=64,
                                       line_end=stall.get("key") if k == last else None)
        sig_addr = {}
        if batch:
            for k in rng.sample(range(len(command.items)), len(command.items)):
                sig_addr[k] = memory.place(command.items[k].sig, gap=64,
                                           line_end=stall.get("sig") if k == last else None)
        segments = []  # (stream offset, address, length, record index, is key or signature)
        base = 0
        for k, item in enumerate(command.items):
            owner = k
            while command.items[owner].shared is not None:
                owner = command.items[owner].shared
            kaddr = key_addr[owner]
            rec = (kaddr.to_bytes(8, "little") + item.msg_addr.to_bytes(8, "little")
                   + item.msg_len.to_bytes(2, "little"))
            if batch:
                rec += item.reserved[:6] + sig_addr[k].to_bytes(8, "little")
            else:
                rec += item.reserved
            memory.data[address + 32 * k:address + 32 * k + 32] = rec
            key_addr_read, msg_addr, msg_len, sig_addr_read = unpack_batch_record(rec)
            segments.append((base, address + 32 * k, 32, k, False))
            if msg_len > MSG_MAX_BYTES:
                status, fail_at = BAD_LENGTH, base + 17
                break
            base += 32
            records.append((msg_addr, msg_len, 1))
            if point_enc is None:
                continue
            point_addr = sig_addr_read if point_enc == G2_COMPRESSED else key_addr_read
            point = bytes(memory.data[point_addr:point_addr + SIZE[point_enc]])
            segments.append((base, point_addr, SIZE[point_enc], k, True))
            st, offset, coords = check(point_enc, point)
            targets, slot = slots_of(point_enc, slot)
            if command.enc == BATCH_SIG:
                assert targets == [9 + 2 * (k % 4), 8 + 2 * (k % 4)], (k, targets)
            for target, c in zip(targets, coords):
                writes.append((target,) + c + (int(st == OK), k))
            if st != OK:
                status, fail_at = st, base + offset
                break
            base += SIZE[point_enc]

    if command.mode == MODE_STALL:
        # param becomes the number of bytes that the deciding byte's beat carries after it, up to
        # the end of its line or of its encoding or record
        where = next(s for s in segments if s[0] <= fail_at < s[0] + s[2])
        byte_address = where[1] + fail_at - where[0]
        after = min(byte_address | 15, where[1] + where[2] - 1) - byte_address
        if command.param == STALL_LAST or after == 0:
            command.param = 0
        else:
            command.param = rng.randrange(1, after + 1)
    if command.enc in RECORD_ENCS:
        reads = [(a, n) for _, a, n, _, _ in segments]

    if command.mode == MODE_FLUSH:
        writes = [w[:4] + (0,) + w[5:] for w in writes]
        records = [r[:2] + (0,) for r in records]
    if command.mode == MODE_ERROR:
        # The reads stop at the segment of the failing beat. A record is reported when its own
        # segment came before it.
        writes = [w[:4] + (0,) + w[5:] for w in writes]
        if command.enc in RECORD_ENCS:
            hit = max(i for i, s in enumerate(segments) if s[0] <= command.param)
            reads = reads[:hit + 1]
            if command.enc == BATCH_RECORD:
                reported = hit
            else:
                reported = sum(1 for s in segments[:hit + 1] if s[4])
            records = records[:reported]
            writes = [w for w in writes if w[5] < reported]
    if not command.pass2:
        writes = []
    reads = [part for a, n in reads for part in split_read(a, n)]
    # A fault decided in the head of a split read leaves the rest of it unread.
    if command.enc in RECORD_ENCS and status != OK:
        base, segment_address = segments[-1][:2]
        if fail_at - base < -segment_address % 16:
            reads = reads[:-1]
    return address, first_slot, status, fail_at, writes, records, reads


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
        if enc == G1_COMPRESSED:
            return encode(enc, FLAG_C | rng.choice([0, FLAG_S]), [coord()])
        if enc == G1_AFFINE:
            return encode(enc, 0, [coord(), coord()])
        return encode(enc, FLAG_C | rng.choice([0, FLAG_S]), [coord(), coord()])

    def record(key_affine, length=None, key=None):
        if length is None:
            length = rng.randrange(MSG_MAX_BYTES + 1)
        if key is None:
            key = good(G1_AFFINE if key_affine else G1_COMPRESSED)
        return Record(rng.randrange(1 << 64), length, rng.randbytes(14), key)

    def records(key_affine, count):
        items = [record(key_affine) for _ in range(count)]
        if count > 2:
            for _ in range(rng.randrange(1, 3)):
                k = rng.randrange(1, count)
                items[k].shared = rng.randrange(k)
                items[k].key = items[items[k].shared].key
        return items

    def bad_key(key_affine):
        key = bytearray(good(G1_AFFINE if key_affine else G1_COMPRESSED))
        key[0] ^= FLAG_S if key_affine else FLAG_C
        return bytes(key)

    commands = []

    def single(enc, data):
        commands.append(Command(enc, rng.randrange(2), [data]))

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

    # canonical and non-canonical infinity, alone and inside a longer command
    for enc, flags in ((G1_COMPRESSED, FLAG_C | FLAG_I), (G1_AFFINE, FLAG_I),
                       (G2_COMPRESSED, FLAG_C | FLAG_I)):
        size = SIZE[enc]
        infinity = bytes([flags]) + bytes(size - 1)
        for pass2 in (0, 1):
            commands.append(Command(enc, pass2, [infinity]))
            encodings = [good(enc) for _ in range(rng.randrange(2, 20))]
            encodings.insert(rng.randrange(1, len(encodings)), infinity)
            commands.append(Command(enc, pass2, encodings))
        for position in (0, 1, 15, 16, 47, 48, size - 1, rng.randrange(1, size)):
            data = bytearray([flags]) + bytearray(size - 1)
            if position == 0:
                data[0] |= 1 << rng.randrange(5)
            else:
                data[position % size] = 1 << rng.randrange(8)
            single(enc, bytes(data))

    # record lengths, each record with a good key
    for length in (0, 1, 4096, 4097, 5000, 0xFFFF):
        key_affine = rng.randrange(2)
        commands.append(Command(PAIR_RECORD, rng.randrange(2), [record(key_affine, length)],
                                key_affine=key_affine))

    # records of both key formats in both passes
    for key_affine in (0, 1):
        for count in (1, 2, 16, 127):
            for pass2 in (0, 1):
                commands.append(Command(PAIR_RECORD, pass2, records(key_affine, count),
                                        key_affine=key_affine))

    # a long record in mid-command, whose key must not be read
    for key_affine in (0, 1):
        for pass2 in (0, 1):
            items = records(key_affine, 5)
            items[2] = record(key_affine, 4097)
            commands.append(Command(PAIR_RECORD, pass2, items, key_affine=key_affine))

    # bad flag in the key of the 127th record
    for key_affine in (0, 1):
        for pass2 in (0, 1):
            items = records(key_affine, 127)
            items[126] = record(key_affine, key=bad_key(key_affine))
            commands.append(Command(PAIR_RECORD, pass2, items, key_affine=key_affine))

    # other key faults behind records: range, infinity and a non-canonical infinity
    for key_affine in (0, 1):
        size, flags = (96, FLAG_I) if key_affine else (48, FLAG_C | FLAG_I)
        faults = [bytes([flags]) + bytes(size - 1), bytes([flags]) + bytes(size - 2) + b"\x01",
                  encode(G1_COMPRESSED, FLAG_C, [P]) if not key_affine
                  else encode(G1_AFFINE, 0, [coord(), P + 1])]
        for key in faults:
            items = records(key_affine, rng.randrange(2, 10))
            items[-1] = record(key_affine, key=key)
            commands.append(Command(PAIR_RECORD, rng.randrange(2), items, key_affine=key_affine))

    # long commands, some with one bad encoding
    for _ in range(60):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED, PAIR_RECORD])
        count = rng.choice([rng.randrange(1, 9), rng.randrange(1, 129)])
        if enc == PAIR_RECORD:
            key_affine = rng.randrange(2)
            items = records(key_affine, min(count, 127))
            if rng.randrange(3) == 0:
                bad = rng.randrange(len(items))
                if rng.randrange(2):
                    items[bad] = record(key_affine, rng.randrange(MSG_MAX_BYTES + 1, 1 << 16))
                else:
                    items[bad] = record(key_affine, key=bad_key(key_affine))
            commands.append(Command(enc, rng.randrange(2), items, key_affine=key_affine))
            continue
        encodings = [good(enc) for _ in range(count)]
        if rng.randrange(3) == 0:
            bad = rng.randrange(count)
            data = bytearray(encodings[bad])
            if rng.randrange(2):
                data[0] ^= rng.choice([FLAG_C, FLAG_I, FLAG_S])
            else:
                k = rng.randrange(len(data) // 48)
                data[48 * k:48 * k + 48] = (P + rng.randrange(0, 4)).to_bytes(48, "big")
                if k == 0:
                    data[0] |= encodings[bad][0] & 0xE0
            encodings[bad] = bytes(data)
        commands.append(Command(enc, rng.randrange(2), encodings))

    # flushes in mid-command
    for _ in range(6):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED])
        encodings = [good(enc) for _ in range(rng.randrange(32, 129))]
        commands.append(Command(enc, rng.randrange(2), encodings, MODE_FLUSH,
                                rng.randrange(10, 600)))
    for _ in range(8):
        key_affine = rng.randrange(2)
        commands.append(Command(PAIR_RECORD, rng.randrange(2),
                                records(key_affine, rng.randrange(4, 40)), MODE_FLUSH,
                                rng.randrange(10, 600), key_affine))

    # bus errors from a given byte of the command's reads on
    for _ in range(6):
        enc = rng.choice([G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED])
        encodings = [good(enc) for _ in range(rng.randrange(4, 64))]
        commands.append(Command(enc, rng.randrange(2), encodings, MODE_ERROR,
                                rng.randrange(0, min(200, SIZE[enc] * len(encodings)))))
    for key_affine in (0, 1):
        key_bytes = 96 if key_affine else 48
        for pass2 in (0, 1):
            for in_key in (0, 1):
                count = rng.randrange(2, 12)
                k = rng.randrange(count)
                offset = k * (32 + key_bytes) + (32 + rng.randrange(key_bytes) if in_key
                                                 else rng.randrange(32))
                commands.append(Command(PAIR_RECORD, pass2, records(key_affine, count),
                                        MODE_ERROR, offset, key_affine))

    # BATCH RECORDS
    def batch_record(key_affine, length=None, key=None, sig=None):
        item = record(key_affine, length, key)
        item.sig = good(G2_COMPRESSED) if sig is None else sig
        return item

    def batch_records(key_affine, count):
        items = records(key_affine, count)
        for item in items:
            item.sig = good(G2_COMPRESSED)
        return items

    def key_faults(key_affine):
        size, flags = (96, FLAG_I) if key_affine else (48, FLAG_C | FLAG_I)
        faults = [bad_key(key_affine),
                  bytes([flags]) + bytes(size - 2) + b"\x01",
                  bytes([flags | 0x01]) + bytes(size - 1),
                  bytes([flags]) + bytes(size - 1)]
        if key_affine:
            faults += [encode(G1_AFFINE, 0, [P, coord()]), encode(G1_AFFINE, 0, [coord(), P])]
        else:
            faults.append(encode(G1_COMPRESSED, FLAG_C | FLAG_S, [P]))
        return faults

    def sig_faults():
        flags = FLAG_C | FLAG_I
        return [encode(G2_COMPRESSED, FLAG_S, [coord(), coord()]),
                bytes([flags | FLAG_S]) + bytes(95),
                bytes([flags]) + bytes(94) + b"\x01",
                bytes([flags]) + bytes(47) + b"\x80" + bytes(47),
                bytes([flags]) + bytes(95),
                encode(G2_COMPRESSED, FLAG_C, [P, coord()]),
                encode(G2_COMPRESSED, FLAG_C | FLAG_S, [coord(), P])]

    # every batch encoding, count, key format and pass
    for enc in BATCH_ENCS:
        for count in (1, 4, 5, 9):
            for key_affine in (0, 1):
                for pass2 in (0, 1):
                    commands.append(Command(enc, pass2, batch_records(key_affine, count),
                                            key_affine=key_affine))

    # rejections in the record, the key and the signature, at the first and the last record
    for enc in BATCH_ENCS:
        for key_affine in (0, 1):
            faults = [("length", None)]
            if enc == BATCH_KEY:
                faults += [("key", data) for data in key_faults(key_affine)]
            if enc == BATCH_SIG and not key_affine:
                faults += [("sig", data) for data in sig_faults()]
            for kind, data in faults:
                for last in (0, 1):
                    items = batch_records(key_affine, rng.choice([1, 4, 5, 9]))
                    k = len(items) - 1 if last else 0
                    if kind == "length":
                        length = rng.choice([MSG_MAX_BYTES + 1,
                                             rng.randrange(MSG_MAX_BYTES + 1, 1 << 16)])
                        items[k] = batch_record(key_affine, length)
                    elif kind == "key":
                        items[k] = batch_record(key_affine, key=data)
                    else:
                        items[k] = batch_record(key_affine, sig=data)
                    commands.append(Command(enc, rng.randrange(2), items, key_affine=key_affine))

    # 127 records, good and with a fault in the last one
    for enc in BATCH_ENCS:
        key_affine = rng.randrange(2)
        commands.append(Command(enc, 1, batch_records(key_affine, 127), key_affine=key_affine))
        items = batch_records(key_affine, 127)
        if enc == BATCH_KEY:
            items[126] = batch_record(key_affine, key=bad_key(key_affine))
        elif enc == BATCH_SIG:
            items[126] = batch_record(key_affine, sig=sig_faults()[0])
        else:
            items[126] = batch_record(key_affine, MSG_MAX_BYTES + 1)
        commands.append(Command(enc, rng.randrange(2), items, key_affine=key_affine))

    # bus errors in a record, a key and a signature
    for enc in BATCH_ENCS:
        for key_affine in (0, 1):
            point = point_of(enc, key_affine)
            for in_point in ((0,) if point is None else (0, 1)):
                count = rng.randrange(2, 12)
                k = rng.randrange(count)
                stride = 32 + (0 if point is None else SIZE[point])
                offset = k * stride + (32 + rng.randrange(SIZE[point]) if in_point
                                       else rng.randrange(32))
                commands.append(Command(enc, rng.randrange(2), batch_records(key_affine, count),
                                        MODE_ERROR, offset, key_affine))

    # flushes in mid-command
    for enc in BATCH_ENCS:
        for _ in range(3):
            key_affine = rng.randrange(2)
            commands.append(Command(enc, rng.randrange(2),
                                    batch_records(key_affine, rng.randrange(4, 40)), MODE_FLUSH,
                                    rng.randrange(10, 600), key_affine))

    rng.shuffle(commands)

    memory = Memory(rng)
    lines = []

    def add_lines(command):
        address, slot, status, fail_at, writes, recs, reads = layout(command, memory, rng)
        lines.append(f"{command.enc} {command.pass2} {len(command.items)} {slot} {address:x} "
                     f"{command.mode} {command.param} {status} {fail_at} {command.key_affine} "
                     f"{len(writes)} {len(recs)} {len(reads)}")
        lines.extend(f"{target} {sign} {inf} {required} {owner} {value:096x}"
                     for target, value, sign, inf, required, owner in writes)
        lines.extend(f"{msg_addr:x} {msg_len} {required}" for msg_addr, msg_len, required in recs)
        lines.extend(f"{addr:x} {length}" for addr, length in reads)

    for command in commands:
        add_lines(command)

    # result encoder: the canonical words STOREd and the bytes expected at out_addr, from the
    # model's encoder. A G1 result has two words (x, y) and the bytes of 96, padded to 192, and
    # its words 2 and 3 are stale values of an earlier job that must be ignored. All-zero words
    # stand for the point at infinity.
    results = []
    for _ in range(24):
        values = [rng.randrange(P) for _ in range(4)]
        if rng.randrange(4) == 0:
            values[rng.randrange(4)] = P - 1
        results.append((0, values))
    for _ in range(12):
        results.append((1, [rng.randrange(P) for _ in range(4)]))
    results += [
        (0, [0, 0, 0, 0]),
        (1, [0, 0, rng.randrange(1, P), rng.randrange(1, P)]),
        (1, [0, 0, 0, 0]),
        (0, [0, 0, 0, 1]),
        (0, [1, 0, 0, 0]),
        (0, [0, rng.randrange(P), rng.randrange(P), rng.randrange(P)]),
        (0, [0, 0, rng.randrange(P), 0]),
        (1, [0, rng.randrange(1, P), 0, 0]),
        (1, [rng.randrange(1, P), 0, 0, 0]),
        (1, [0, 1, 0, 0]),
    ]
    rng.shuffle(results)
    with open(args.out / "outs.txt", "w") as f:
        f.write(f"{len(results)}\n")
        for g1, values in results:
            if g1:
                point = None if values[:2] == [0, 0] else (values[0], values[1])
                expected = model.g1_uncompressed(point) + bytes(96)
            elif values == [0, 0, 0, 0]:
                expected = model.g2_uncompressed(None)
            else:
                point = ((values[1], values[0]), (values[3], values[2]))
                expected = model.g2_uncompressed(point)
            # some writes straddle a 4 KiB boundary, which the memory master splits
            if rng.randrange(3) == 0:
                address = (rng.randrange(1, 1 << 28) << 12) - rng.randrange(1, 96 if g1 else 192)
            else:
                address = rng.randrange(1 << 40)
            words = " ".join(f"{v:096x}" for v in values)
            f.write(f"{address:x} {int(rng.randrange(5) == 0)} {g1} {words} {expected.hex()}\n")

    # STALLED BEATS
    # Each fault is decided by one byte, and the beat that carries it is followed by a long stall
    # of its read. That beat ends on the byte, or runs on to the end of its 16-byte line. These
    # cases come last, so that the commands above keep their order and places.
    p_bytes = P.to_bytes(48, "big")

    def beyond_p(k):
        # a coordinate equal to p up to byte k and above it there
        limit = 0x1F if k == 0 else 0xFF
        while p_bytes[k] >= limit:
            k = rng.randrange(48)
            limit = 0x1F if k == 0 else 0xFF
        top = bytes([rng.randrange(p_bytes[k] + 1, limit + 1)])
        return int.from_bytes(p_bytes[:k] + top + rng.randbytes(47 - k), "big")

    def flag_fault(enc):
        size = SIZE[enc]
        data = bytearray([FLAG_I if enc == G1_AFFINE else FLAG_C | FLAG_I]) + bytearray(size - 1)
        choice = rng.randrange(3)
        if choice == 0:
            data[0] |= 1 << rng.randrange(5)  # 0xC4 and the like
        elif choice == 1:
            data[rng.randrange(1, size)] = rng.randrange(1, 256)
        else:
            data = bytearray(good(enc))
            data[0] ^= FLAG_S if enc == G1_AFFINE else FLAG_C
        return bytes(data)

    def range_fault(enc, coordinate):
        values = [coord() for _ in range(SIZE[enc] // 48)]
        values[coordinate] = beyond_p(rng.randrange(48))
        flags = 0 if enc == G1_AFFINE else FLAG_C | rng.choice([0, FLAG_S])
        return encode(enc, flags, values)

    stall_cases = []
    for enc in (G1_COMPRESSED, G1_AFFINE, G2_COMPRESSED):
        faults = [flag_fault(enc)] + [range_fault(enc, k) for k in range(SIZE[enc] // 48)]
        for data in faults:
            for position in (STALL_LAST, STALL_OTHER):
                encodings = [good(enc) for _ in range(rng.randrange(3))] + [data]
                stall_cases.append(Command(enc, rng.randrange(2), encodings, MODE_STALL,
                                           position))
    for enc in RECORD_ENCS:
        for key_affine in ((0, 1) if enc == PAIR_RECORD else (rng.randrange(2),)):
            point = point_of(enc, key_affine)
            for kind in ["length"] + ([] if point is None else ["flags", "range"]):
                for position in (STALL_LAST, STALL_OTHER):
                    items = batch_records(key_affine, rng.randrange(1, 4))
                    if kind == "length":
                        items.append(batch_record(key_affine,
                                                  rng.randrange(MSG_MAX_BYTES + 1, 1 << 16)))
                    else:
                        data = (flag_fault(point) if kind == "flags"
                                else range_fault(point, rng.randrange(SIZE[point] // 48)))
                        if point == G2_COMPRESSED:
                            items.append(batch_record(key_affine, sig=data))
                        else:
                            items.append(batch_record(key_affine, key=data))
                    stall_cases.append(Command(enc, rng.randrange(2), items, MODE_STALL,
                                               position, key_affine))
    rng.shuffle(stall_cases)
    for command in stall_cases:
        add_lines(command)
    commands += stall_cases

    with open(args.out / "commands.txt", "w") as f:
        f.write(f"{len(commands)}\n" + "\n".join(lines) + "\n")

    with open(args.out / "mem.hex", "w") as f:
        f.write("\n".join(f"{b:02x}" for b in memory.data) + "\n")


if __name__ == "__main__":
    main()
