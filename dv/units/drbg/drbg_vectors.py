#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from hbv_model import drbg  # noqa: E402

# Each case is the order in which the testbench expects commands to take effect and generate
# calls to end: I instantiate, F instantiate whose self-test is made to fail, R reseed,
# U uninstantiate, X reset, and a count of calls.
CASES = {
    "stream": ["I", 16],
    "reseed": ["I", 3, "R", 5, "R", 2],
    "interval": ["I", 3, "R", 2],
    "uninstantiate": ["I", 2, "U"],
    "selftest": ["I", 1, "F", "I", 2],
    "flush": ["I", 5],
    "order": ["I", 400],
    "reset": ["I", "X", "I", "X", "I", 2],
}


def case_lines(steps, rng):
    model = drbg.HashDrbg()
    lines = []
    for step in steps:
        if isinstance(step, int):
            for _ in range(step):
                lines.append(f"B {model.generate_block().hex()}")
            continue
        entropy = rng.randbytes(drbg.ENTROPY_BYTES)
        nonce = rng.randbytes(drbg.NONCE_BYTES)
        if step == "I":
            model.instantiate(entropy, nonce)
            lines.append(f"I {entropy.hex()} {nonce.hex()}")
        elif step == "F":
            model.uninstantiate()
            lines.append(f"F {entropy.hex()} {nonce.hex()}")
        elif step == "R":
            model.reseed(entropy)
            lines.append(f"R {entropy.hex()}")
        else:
            model.uninstantiate()
            lines.append(step)
    return lines


def main():
    parser = argparse.ArgumentParser(description="Write the DRBG unit test's expected streams.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for index, (name, steps) in enumerate(CASES.items()):
        rng = random.Random(args.seed * 1000 + index)
        (args.out / f"{name}.vec").write_text("\n".join(case_lines(steps, rng)) + "\n")


if __name__ == "__main__":
    main()
