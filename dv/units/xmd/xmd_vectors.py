#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

from cryptography.hazmat.primitives import hashes

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model.hash_to_curve import expand_message_xmd as model_expand  # noqa: E402

LEN_G2 = 256
LEN_G1 = 128
DST_LENGTHS = [1, 55, 56, 63, 64, 255, 43, 100]
EDGE_LENGTHS = [0, 1, 55, 56, 63, 64, 65, 119, 120, 4096]
EDGE_LENGTHS_G1 = [0, 1, 32, 55, 56, 64, 119, 4096]
MEMORY_BYTES = 1 << 17
MODE_NORMAL, MODE_FLUSH, MODE_ERROR = 0, 1, 2


def sha256(data: bytes) -> bytes:
    digest = hashes.Hash(hashes.SHA256())
    digest.update(data)
    return digest.finalize()


def expand_message_xmd(msg: bytes, dst: bytes, length: int) -> bytes:
    ell = (length + 31) // 32
    dst_prime = dst + bytes([len(dst)])
    msg_prime = bytes(64) + msg + length.to_bytes(2, "big") + b"\x00" + dst_prime
    b0 = sha256(msg_prime)
    blocks = [sha256(b0 + b"\x01" + dst_prime)]
    for i in range(2, ell + 1):
        mixed = bytes(x ^ y for x, y in zip(b0, blocks[-1]))
        blocks.append(sha256(mixed + bytes([i]) + dst_prime))
    return b"".join(blocks)[:length]


def expected_words(msg: bytes, dst: bytes, g1: int) -> list:
    length = LEN_G1 if g1 else LEN_G2
    out = expand_message_xmd(msg, dst, length)
    if model_expand(msg, dst, length) != out:
        raise SystemExit(f"model and SHA-256 library disagree on a {length}-byte expansion")
    return [out[32 * i:32 * i + 32] for i in range(length // 32)]


def main() -> None:
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # DST slots, padded with junk that the unit must ignore
    dsts = [bytes(rng.randrange(256) for _ in range(n)) for n in DST_LENGTHS]
    with open(args.out / "dst.hex", "w") as f:
        for dst in dsts:
            padded = dst + bytes(rng.randrange(256) for _ in range(256 - len(dst)))
            f.write("\n".join(f"{b:02x}" for b in padded) + "\n")
    with open(args.out / "dst_len.hex", "w") as f:
        f.write("\n".join(f"{len(d):02x}" for d in dsts) + "\n")

    # Jobs: every edge length against every boundary DST length, then random ones, for 256-byte
    # (G2) and 128-byte (G1) expansions, shuffled so that both kinds share the streams
    jobs = []
    for g1, lengths in ((0, EDGE_LENGTHS), (1, EDGE_LENGTHS_G1)):
        for length in lengths:
            for slot in range(6):
                jobs.append((length, slot, MODE_NORMAL, 0, g1))
    for _ in range(40):
        length = rng.choice([rng.randrange(0, 200), rng.randrange(0, 4097)])
        jobs.append((length, rng.randrange(8), MODE_NORMAL, 0, rng.randrange(2)))
    for g1 in (0, 1):
        for _ in range(4):
            length = rng.randrange(64, 2000)
            jobs.append((length, rng.randrange(8), MODE_FLUSH, rng.randrange(20, 1500), g1))
        for _ in range(3):
            jobs.append((rng.randrange(100, 1000), rng.randrange(8), MODE_ERROR,
                         rng.randrange(0, 5), g1))
        # Flushed while a load-buffer write waits
        for _ in range(2):
            jobs.append((rng.randrange(64, 2000), rng.randrange(8), MODE_FLUSH, 0, g1))
    rng.shuffle(jobs)

    memory = bytearray(rng.randrange(256) for _ in range(MEMORY_BYTES))
    address = 0x40
    lines = []
    for length, slot, mode, param, g1 in jobs:
        address += rng.randrange(0, 97)
        if address + length > MEMORY_BYTES:
            address = rng.randrange(0, 64)
        msg = bytes(memory[address:address + length])
        words = " ".join(word.hex() for word in expected_words(msg, dsts[slot], g1))
        lines.append(f"{address:x} {length} {slot} {mode} {param} {g1} {words}")
        address += length
    with open(args.out / "mem.hex", "w") as f:
        f.write("\n".join(f"{b:02x}" for b in memory) + "\n")
    with open(args.out / "jobs.txt", "w") as f:
        f.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
