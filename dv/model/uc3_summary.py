#!/usr/bin/env python3
# =============================================================================
# uc3_summary.py : blind acquisition success rate over the seeded trials
# =============================================================================
import pathlib
import re
import sys

REQUIRED = 0.95
STATES = ["SEARCH", "FREQ", "PHASE", "TRACK", "LOCKED"]


def read_truth(path):
    """(useful-part start, symbol period) of every transmitted symbol, ADC samples."""
    rows = []
    if path.exists():
        for line in path.read_text().split("\n"):
            fields = line.split()
            if len(fields) >= 7 and not line.startswith("#"):
                n, ng = int(fields[3]), int(fields[4])
                rows.append((float(fields[6]), 8 * (n + ng)))
    return rows


def symbol_states(run, rows):
    """State of the window taken on each transmitted symbol up to the last window.

    A symbol without a window is in SEARCH. The run ends after the last one.
    """
    states = ["SEARCH"] * len(rows)
    path = run / "timing.txt"
    if not path.exists() or not rows:
        return states
    last = -1
    for line in path.read_text().split("\n"):
        fields = line.split()
        if len(fields) < 3:
            continue
        start = float(fields[2])
        tx = min(range(len(rows)), key=lambda i: abs(rows[i][0] - start))
        if abs(rows[tx][0] - start) < 0.5 * rows[tx][1]:
            state = int(fields[1])
            states[tx] = STATES[state] if state < len(STATES) else fields[1]
            last = max(last, tx)
    return states[:last + 1] if last >= 0 else states


def runs(states):
    """SEARCH x3, FREQ x2, ... for a list of states."""
    groups = []
    for state in states:
        if groups and groups[-1][0] == state:
            groups[-1][1] += 1
        else:
            groups.append([state, 1])
    return ", ".join(f"{s} x{c}" if c > 1 else s for s, c in groups)


def lock_time(run, rows):
    """First LOCKED of the run in symbols from the first sample, with its pair."""
    log = run / "sim.log"
    text = log.read_text() if log.exists() else ""
    found = re.search(r"^top: LOCKED at ADC sample (\d+), mode (\d) guard (\d)", text, re.M)
    if not found or not rows:
        return "no lock in the file"
    sample, mode, guard = (int(x) for x in found.groups())
    return f"LOCKED after {sample / rows[0][1]:.2f} symbols on mode {mode + 1} guard {guard}"


def main():
    build = pathlib.Path(sys.argv[1])
    trials = sys.argv[2].split()
    name = sys.argv[3] if len(sys.argv) > 3 else "top_uc3"
    results = build / "results"
    misses = [t for t in trials
              if not (results / t).exists() or (results / t).read_text().strip() != "pass"]
    rate = 1.0 - len(misses) / len(trials)
    for t in misses:
        run = build / "tb" / t
        rows = read_truth(run / "truth.txt")
        print(f"miss: {t}: {lock_time(run, rows)}")
        print(f"      state per symbol: {runs(symbol_states(run, rows))}")
    print(f"{name}: {len(trials) - len(misses)} of {len(trials)} trials locked on the "
          f"correct mode and guard within 12 symbols ({100 * rate:.1f}%)")
    if rate >= REQUIRED:
        print(f"TEST PASSED {name}")
        return 0
    print(f"TEST FAILED {name}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
