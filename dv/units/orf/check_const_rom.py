#!/usr/bin/env python3
import argparse
import pathlib
import sys

MODEL_DIR = pathlib.Path(__file__).resolve().parents[2] / "model"
sys.path.insert(0, str(MODEL_DIR))

from hbv_model import consts, field  # noqa: E402

FIXED_ENTRIES = 64
FROB_BASE = 32


# Expected entries from the reference model: the ones it states, then the Frobenius block.
def expected_entries():
    expected = {index: (name, value) for index, name, value in consts.fixed_entries()}
    for k in (1, 2, 3):
        for j in range(1, 6):
            gamma = field.f2_pow(field.XI, j * (field.P**k - 1) // 6)
            index = FROB_BASE + 10 * (k - 1) + 2 * (j - 1)
            expected[index] = (f"gamma({k},{j}).c0", field.to_mont(gamma[0]))
            expected[index + 1] = (f"gamma({k},{j}).c1", field.to_mont(gamma[1]))
    return expected


def main():
    parser = argparse.ArgumentParser(description="Compare the constant ROM table with the model.")
    parser.add_argument("memh", type=pathlib.Path, help="table written by gen_const_rom.py --memh")
    args = parser.parse_args()

    table = [int(line, 16) for line in args.memh.read_text().split()]
    expected = expected_entries()
    passed = failed = 0
    for index in range(FIXED_ENTRIES):
        name, value = expected.get(index, ("unused", 0))
        if table[index] == value:
            passed += 1
        else:
            failed += 1
            print(f"FAIL entry {index} ({name}): {table[index]:096x}, model {value:096x}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or len(table) != FIXED_ENTRIES else 0


if __name__ == "__main__":
    sys.exit(main())
