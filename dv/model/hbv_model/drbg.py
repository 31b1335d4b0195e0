"""Hash_DRBG of NIST SP 800-90A Rev. 1 over SHA-256, as the block's DRBG runs it."""

import argparse

from cryptography.hazmat.primitives import hashes

SEEDLEN = 440
SEED_BYTES = SEEDLEN // 8
SEED_MASK = (1 << SEEDLEN) - 1
OUTLEN = 256
ENTROPY_BYTES = 32
NONCE_BYTES = 16
SCALAR_BITS = 64
INTERVAL_MAX = (1 << 32) - 1

# Built-in seed of the known-answer test that runs at every INSTANTIATE.
SELFTEST_ENTROPY = bytes(range(0x00, 0x20))
SELFTEST_NONCE = bytes(range(0x20, 0x30))


class ReseedRequired(Exception):
    pass


def sha256(data):
    digest = hashes.Hash(hashes.SHA256())
    digest.update(data)
    return digest.finalize()


def hash_df(data, bits):
    out = b""
    counter = 1
    while len(out) * 8 < bits:
        out += sha256(bytes([counter]) + bits.to_bytes(4, "big") + data)
        counter += 1
    return out[: (bits + 7) // 8]


def _to_int(data):
    return int.from_bytes(data, "big")


def _to_bytes(value):
    return value.to_bytes(SEED_BYTES, "big")


def scalar_of(block):
    """Leftmost 64 bits of a generate call's Hashgen block, with bit 63 set."""
    return _to_int(block[: SCALAR_BITS // 8]) | (1 << (SCALAR_BITS - 1))


class HashDrbg:
    def __init__(self, interval=INTERVAL_MAX):
        self.interval = interval
        self.uninstantiate()

    def uninstantiate(self):
        self.v = 0
        self.c = 0
        self.counter = 0
        self.instantiated = False

    def _set_seed(self, seed):
        self.v = _to_int(seed)
        self.c = _to_int(hash_df(b"\x00" + seed, SEEDLEN))
        self.counter = 1
        self.instantiated = True

    def instantiate(self, entropy, nonce):
        assert len(entropy) == ENTROPY_BYTES and len(nonce) == NONCE_BYTES
        self._set_seed(hash_df(entropy + nonce, SEEDLEN))

    def reseed(self, entropy):
        assert self.instantiated and len(entropy) == ENTROPY_BYTES
        self._set_seed(hash_df(b"\x01" + _to_bytes(self.v) + entropy, SEEDLEN))

    @property
    def reseed_required(self):
        return self.instantiated and self.counter > self.interval

    def generate_block(self):
        """One generate call of at most 256 bits: the Hashgen block, then the state update."""
        assert self.instantiated
        if self.counter > self.interval:
            raise ReseedRequired()
        v_bytes = _to_bytes(self.v)
        block = sha256(v_bytes)
        h = _to_int(sha256(b"\x03" + v_bytes))
        self.v = (self.v + h + self.c + self.counter) & SEED_MASK
        self.counter += 1
        return block

    def generate_scalar(self):
        return scalar_of(self.generate_block())


def selftest_block():
    drbg = HashDrbg()
    drbg.instantiate(SELFTEST_ENTROPY, SELFTEST_NONCE)
    return drbg.generate_block()


def seed_words(data):
    """Seed register words of a seed string, byte k in byte k mod 4 of word k / 4."""
    return [int.from_bytes(data[k:k + 4], "little") for k in range(0, len(data), 4)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true", help="the known-answer constant")
    parser.add_argument("--entropy", help="hexadecimal entropy input, 32 bytes")
    parser.add_argument("--nonce", help="hexadecimal nonce, 16 bytes")
    parser.add_argument("--calls", type=int, default=4)
    args = parser.parse_args()
    if args.selftest or not args.entropy:
        print(f"selftest {selftest_block().hex()}")
        return
    drbg = HashDrbg()
    drbg.instantiate(bytes.fromhex(args.entropy), bytes.fromhex(args.nonce or "00" * NONCE_BYTES))
    for call in range(args.calls):
        print(f"call {call} scalar {drbg.generate_scalar():016x}")


if __name__ == "__main__":
    main()
