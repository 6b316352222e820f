#!/usr/bin/env python3
# =============================================================================
# uc3_summary.py : blind acquisition success rate over the seeded trials
# =============================================================================
import pathlib
import re
import sys

REQUIRED = 0.95
STATES = ["SEARCH", "FREQ", "PHASE", "TRACK", "LOCKED"]


def history(build, trial):
    """Lock line and the state of every window of one trial."""
    log = build / "logs" / f"{trial}.log"
    text = log.read_text() if log.exists() else ""
    lock = re.search(r"^(locked after .*|FAIL: .*)$", text, re.M)
    windows = build / "tb" / trial / "timing.txt"
    states = []
    if windows.exists():
        for line in windows.read_text().split("\n"):
            fields = line.split()
            if len(fields) >= 2:
                states.append(STATES[int(fields[1])] if int(fields[1]) < 5 else fields[1])
    return (lock.group(1) if lock else "no result in the log"), states


def main():
    build = pathlib.Path(sys.argv[1])
    trials = sys.argv[2].split()
    results = build / "results"
    misses = [t for t in trials
              if not (results / t).exists() or (results / t).read_text().strip() != "pass"]
    rate = 1.0 - len(misses) / len(trials)
    for t in misses:
        lock, states = history(build, t)
        print(f"miss: {t}: {lock}")
        print(f"      state per window: {' '.join(states) if states else 'no window'}")
    print(f"use case 3: {len(trials) - len(misses)} of {len(trials)} trials locked on the "
          f"correct mode and guard within 12 symbols ({100 * rate:.1f}%)")
    if rate >= REQUIRED:
        print("TEST PASSED top_uc3")
        return 0
    print("TEST FAILED top_uc3")
    return 1


if __name__ == "__main__":
    sys.exit(main())
