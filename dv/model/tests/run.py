import argparse
import importlib
import pathlib
import random
import sys
import time
import traceback

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="run checks whose name contains this text")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    passed = failed = 0
    for path in sorted(HERE.glob("check_*.py")):
        module = importlib.import_module(path.stem)
        for name in sorted(n for n in dir(module) if n.startswith("test_")):
            full = f"{path.stem}.{name}"
            if args.only and args.only not in full:
                continue
            rng = random.Random(f"{args.seed}:{full}")
            start = time.time()
            try:
                getattr(module, name)(rng)
            except Exception:
                failed += 1
                print(f"FAIL {full}")
                traceback.print_exc()
            else:
                passed += 1
                if args.verbose:
                    print(f"pass {full} ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
