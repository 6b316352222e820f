#!/usr/bin/env python3
# =============================================================================
# uc3_summary.py : blind acquisition success rate over the seeded trials
# =============================================================================
import pathlib
import sys

REQUIRED = 0.95


def main():
    results = pathlib.Path(sys.argv[1])
    trials = sys.argv[2].split()
    misses = [t for t in trials
              if not (results / t).exists() or (results / t).read_text().strip() != "pass"]
    rate = 1.0 - len(misses) / len(trials)
    for t in misses:
        print(f"miss: {t}")
    print(f"use case 3: {len(trials) - len(misses)} of {len(trials)} trials locked on the "
          f"correct mode and guard within 12 symbols ({100 * rate:.1f}%)")
    if rate >= REQUIRED:
        print("TEST PASSED top_uc3")
        return 0
    print("TEST FAILED top_uc3")
    return 1


if __name__ == "__main__":
    sys.exit(main())
