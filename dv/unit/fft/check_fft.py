#!/usr/bin/env python3
# =============================================================================
# check_fft.py : checks a jcs_fft testbench log against NumPy
# =============================================================================
"""Check every carrier symbol and delay profile of a tb_fft log.

Expected spectra come from numpy.fft. The block exponent and the mantissas are
also compared with fft_model.py, a NumPy model of the scaling and rounding
rules of the specification.
"""
import math
import sys

import numpy as np

import fft_model


def bound_rms(stages, size, exponent, input_exponent):
    return 0.75 * math.sqrt(stages) + 0.5 * math.sqrt(size) * 2.0 ** (input_exponent - exponent)


def bound_max(stages, size, exponent, input_exponent):
    return 2.0 * stages + 2.0 * math.sqrt(size) * 2.0 ** (input_exponent - exponent)


class Log:
    def __init__(self, name):
        self.windows = {}      # (symbol, branch) -> (mode, samples, reset epoch)
        self.carriers = {}     # (symbol, branch) -> list of (index, i, q, exp, sos, eos)
        self.order = {}        # symbol -> list of (branch, index)
        self.grids = []        # (exponent, samples, epoch)
        self.profiles = []     # list of lists of (index, i, q, exp, last), epoch
        self.aborts = set()
        self.overruns = 0
        self.epoch = 0
        self.end = None
        self.test = None
        self.branches = 1
        profile = []
        with open(name) as handle:
            lines = iter(handle.read().split("\n"))
            for line in lines:
                field = line.split()
                if not field:
                    continue
                tag = field[0]
                if tag == "T":
                    self.test, self.branches = field[1], int(field[2])
                elif tag == "W":
                    symbol, branch, mode = map(int, field[1:4])
                    size = 2048 << mode
                    data = np.array([next(lines).split() for _ in range(size)], dtype=np.int64)
                    self.windows[(symbol, branch)] = (mode, data[:, 0] + 1j * data[:, 1],
                                                      self.epoch)
                elif tag == "G":
                    exponent = int(field[1])
                    data = np.array([next(lines).split() for _ in range(2048)], dtype=np.int64)
                    self.grids.append((exponent, data[:, 0], data[:, 1], self.epoch))
                    profile = []
                elif tag == "C":
                    symbol, branch, index, i, q, exp, sos, eos = map(int, field[1:9])
                    self.carriers.setdefault((symbol, branch), []).append(
                        (index, i, q, exp, sos, eos, self.epoch))
                    self.order.setdefault(symbol, []).append((branch, index))
                elif tag == "P":
                    profile.append(tuple(map(int, field[1:6])))
                    if int(field[5]) == 1:
                        self.profiles.append((profile, self.epoch))
                        profile = []
                elif tag == "A":
                    self.aborts.add((int(field[1]), int(field[2])))
                elif tag == "O":
                    self.overruns += 1
                elif tag == "X":
                    self.epoch += 1
                elif tag == "E":
                    self.end = tuple(map(int, field[1:5]))


def compare(label, mantissa, exponent, reference, stages, size, input_exponent, model, failures):
    error = np.abs(mantissa * 2.0 ** exponent - reference) / 2.0 ** exponent
    rms = float(np.sqrt(np.mean(error ** 2)))
    peak = float(error.max())
    limit_rms = bound_rms(stages, size, exponent, input_exponent)
    limit_max = bound_max(stages, size, exponent, input_exponent)
    model_mantissa, model_exponent = model
    exact = exponent == model_exponent and np.array_equal(mantissa, model_mantissa)
    status = "ok"
    if rms > limit_rms or peak > limit_max:
        status = "BOUND"
    if not exact:
        status += " MODEL"
    signal = float(np.mean(np.abs(reference) ** 2)) / 4.0 ** exponent
    sqnr = 10 * np.log10(signal / max(rms ** 2, 1e-30))
    print(f"{label}: exponent {exponent} (model {model_exponent}), error rms {rms:.2f} "
          f"<= {limit_rms:.2f}, max {peak:.2f} <= {limit_max:.2f} LSB, SQNR {sqnr:.1f} dB, "
          f"{status}")
    if status != "ok":
        failures.append(label)
    return exponent


def main():
    log = Log(sys.argv[1])
    failures = []
    if log.end is None:
        print("ERROR: log has no end record")
        sys.exit(1)
    sent, symbols_out, overruns, tb_errors = log.end
    if tb_errors:
        failures.append("testbench errors")

    # Forward transforms
    exponents = {}
    complete = 0
    for (symbol, branch), (mode, samples, epoch) in sorted(log.windows.items()):
        size = 2048 << mode
        stages = 11 + mode
        count = 1404 * (1 << mode) + 1
        rows = log.carriers.get((symbol, branch), [])
        interrupted = epoch < log.epoch and all(r[6] == epoch for r in rows) is False
        if len(rows) != count:
            if log.epoch > epoch or log.test == "drops":
                print(f"symbol {symbol} branch {branch}: {len(rows)} carriers, dropped or reset")
                continue
            failures.append(f"symbol {symbol} branch {branch}: {len(rows)} of {count} carriers")
            continue
        del interrupted
        complete += 1
        index = np.array([r[0] for r in rows])
        if not np.array_equal(index, np.arange(count)):
            failures.append(f"symbol {symbol} branch {branch}: carrier order")
            continue
        exps = {r[3] for r in rows}
        if len(exps) != 1:
            failures.append(f"symbol {symbol} branch {branch}: exponent not constant")
            continue
        exponent = exps.pop()
        mantissa = np.array([r[1] + 1j * r[2] for r in rows])
        bins = (np.arange(count) - (count - 1) // 2) % size
        reference = np.fft.fft(samples)[bins]
        model_full, model_exp = fft_model.transform(samples.real.astype(np.int64),
                                                     samples.imag.astype(np.int64), stages,
                                                     inverse=False)
        exponents[(symbol, branch)] = compare(
            f"symbol {symbol} branch {branch} N {size}", mantissa, exponent, reference, stages,
            size, 0, (model_full[bins], model_exp), failures)

    # Read-out order, A(k) then B(k), framing
    for symbol, order in log.order.items():
        branches = sorted({b for b, _ in order})
        expect = [(b, k) for k in range(len(order) // len(branches)) for b in branches]
        if order != expect and log.test not in ("reset", "drops"):
            failures.append(f"symbol {symbol}: read-out order")
        for branch in branches:
            rows = log.carriers[(symbol, branch)]
            if len(rows) == 1404 * 1 + 1 or len(rows) in (2809, 5617):
                if rows[0][4] != (branch == branches[0]) or any(r[4] for r in rows[1:]):
                    failures.append(f"symbol {symbol}: sos")
                if rows[-1][5] != (branch == branches[-1]) or any(r[5] for r in rows[:-1]):
                    failures.append(f"symbol {symbol}: eos")

    # Inverse transforms, matched to the grids in order
    grids = [g for g in log.grids]
    done = 0
    for number, (exponent_in, re, im, epoch) in enumerate(grids):
        later = [p for p in log.profiles if p[1] == epoch]
        if done >= len(log.profiles) or log.profiles[done][1] != epoch:
            if log.epoch > epoch:
                print(f"grid {number}: reset before its profile")
                continue
            failures.append(f"grid {number}: no profile")
            continue
        del later
        rows, _ = log.profiles[done]
        done += 1
        if [r[0] for r in rows] != list(range(2048)):
            failures.append(f"grid {number}: profile order")
            continue
        exps = {r[3] for r in rows}
        if len(exps) != 1:
            failures.append(f"grid {number}: exponent not constant")
            continue
        exponent = exps.pop()
        mantissa = np.array([r[1] + 1j * r[2] for r in rows])
        reference = np.fft.ifft(re + 1j * im) * 2048 * 2.0 ** exponent_in
        model_out, model_exp = fft_model.transform(re, im, 11, inverse=True)
        label = f"grid {number} exponent {exponent_in}"
        compare(label, mantissa * 1.0, exponent, reference, 11, 2048, exponent_in,
                (model_out, model_exp + exponent_in), failures)
        if exponent > exponent_in and np.abs(mantissa).max() < 2 ** 13:
            failures.append(f"{label}: mantissa not normalized")

    # Exponent follows the amplitude, up and down
    if log.test == "exponent":
        for branch in range(log.branches):
            series = [exponents[(s, b)] for (s, b) in sorted(exponents) if b == branch]
            rising, falling = series[:12], series[12:]
            print(f"branch {branch} exponents {series}")
            if any(b < a for a, b in zip(rising, rising[1:])) or \
               any(b > a for a, b in zip(falling, falling[1:])):
                failures.append(f"branch {branch}: exponent not monotonic with amplitude")
            if series[-1] != series[0] or series[11] <= series[0]:
                failures.append(f"branch {branch}: exponent does not follow amplitude")

    # Every window leaves as one symbol or one counted drop
    if log.test == "drops":
        print(f"drops: {len(log.windows)} windows, {complete} transformed, "
              f"{log.overruns} overruns")
        if len(log.windows) != complete + log.overruns or log.overruns == 0:
            failures.append("windows, symbols and drops do not add up")
    elif log.overruns:
        failures.append(f"{log.overruns} overruns")

    print(f"{log.test}: {len(log.windows)} windows, {complete} transformed, "
          f"{done} profiles, {len(failures)} failures")
    for failure in failures:
        print("FAIL", failure)
    if failures:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
