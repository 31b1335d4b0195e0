#!/usr/bin/env python3
import argparse
import random
from pathlib import Path

from cryptography.hazmat.primitives import hashes

LEN_IN_BYTES = 256
DST_LENGTHS = [1, 55, 56, 63, 64, 255, 43, 100]
EDGE_LENGTHS = [0, 1, 55, 56, 63, 64, 65, 119, 120, 4096]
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


# RFC 9380, appendix K.1: msg "" and len_in_bytes 0x20
RFC_DST = b"QUUX-V01-CS02-with-expander-SHA256-128"
RFC_UNIFORM = "68a985b87eb6b46952128911f2a4412bbc302a9d759667f87f7a21d803f07235"


def main() -> None:
    if expand_message_xmd(b"", RFC_DST, 0x20).hex() != RFC_UNIFORM:
        raise SystemExit("expand_message_xmd disagrees with RFC 9380 K.1")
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

    # Jobs: every edge length against every boundary DST length, then random ones
    jobs = []
    for length in EDGE_LENGTHS:
        for slot in range(6):
            jobs.append((length, slot, MODE_NORMAL, 0))
    for _ in range(30):
        length = rng.choice([rng.randrange(0, 200), rng.randrange(0, 4097)])
        jobs.append((length, rng.randrange(8), MODE_NORMAL, 0))
    for _ in range(4):
        length = rng.randrange(64, 2000)
        jobs.append((length, rng.randrange(8), MODE_FLUSH, rng.randrange(20, 1500)))
    for _ in range(3):
        jobs.append((rng.randrange(100, 1000), rng.randrange(8), MODE_ERROR, rng.randrange(0, 5)))
    # Flushed while a load-buffer write waits
    for _ in range(2):
        jobs.append((rng.randrange(64, 2000), rng.randrange(8), MODE_FLUSH, 0))
    rng.shuffle(jobs)

    memory = bytearray(rng.randrange(256) for _ in range(MEMORY_BYTES))
    address = 0x40
    lines = []
    for length, slot, mode, param in jobs:
        address += rng.randrange(0, 97)
        if address + length > MEMORY_BYTES:
            address = rng.randrange(0, 64)
        msg = bytes(memory[address:address + length])
        out = expand_message_xmd(msg, dsts[slot], LEN_IN_BYTES)
        words = " ".join(out[32 * i:32 * i + 32].hex() for i in range(8))
        lines.append(f"{address:x} {length} {slot} {mode} {param} {words}")
        address += length
    with open(args.out / "mem.hex", "w") as f:
        f.write("\n".join(f"{b:02x}" for b in memory) + "\n")
    with open(args.out / "jobs.txt", "w") as f:
        f.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
