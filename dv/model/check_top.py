#!/usr/bin/env python3
# =============================================================================
# check_top.py : top-level run against the model and the truth
# =============================================================================
import argparse
import dataclasses
import pathlib
import pickle
import re
import sys

import numpy as np

from jcsmodel import ofdm
from jcsmodel.equalizer import mer_db
from jcsmodel.signal import significant


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_stream(path, scale):
    packets = {}
    order = []
    if not path.exists():
        return packets, order
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if data.size == 0:
        return packets, order
    symbols = data[:, 0]
    starts = np.flatnonzero(data[:, 1] == 0)
    for a, b in zip(starts, list(starts[1:]) + [len(data)]):
        number = int(symbols[a])
        packets[len(order)] = (data[a:b, 2] + 1j * data[a:b, 3]) / scale
        order.append(number)
    return packets, order


def read_fft(path):
    """Carriers of the primary branch per symbol number, with the state."""
    result = {}
    if not path.exists():
        return result
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if data.size == 0:
        return result
    data = data[data[:, 1] == 0]
    for number in np.unique(data[:, 0]):
        rows = data[data[:, 0] == number]
        r = rows[0, 7] / 4096.0 if rows.shape[1] > 7 else None
        result[int(number)] = (rows[:, 2], (rows[:, 3] + 1j * rows[:, 4]) * 2.0 ** rows[:, 5],
                               int(rows[-1, 6]), r)
    return result


def best_match(carriers, symbols):
    errors = []
    for sym in symbols:
        if sym.carriers.size != carriers.size:
            errors.append(np.inf)
            continue
        data = sym.kind == 0
        errors.append(np.sum(np.abs(carriers[data] - sym.carriers[data]) ** 2))
    return int(np.argmin(errors))


def map_symbols(packets, order, symbols):
    """Transmitted symbol of every output symbol.

    Symbol numbers restart after a reset or a soft restart, so every run of
    increasing numbers is placed by its own first packet.
    """
    mapping = {}
    previous = None
    for position, n in enumerate(order):
        if previous is None or n <= previous:
            base, first = best_match(packets[position], symbols), n
        mapping[position] = base + ((n - first) & 0xFFFF)
        previous = n
    return mapping


# -----------------------------------------------------------------------------
# Timing from the FFT output against the transmitted carriers
# -----------------------------------------------------------------------------
def moved(paths, sym, sc):
    """Paths of a symbol, after the delay step of the scenario."""
    if sc.delay_step is None or sym.index < sc.delay_step[0]:
        return paths
    return [dataclasses.replace(p, delay=p.delay + sc.delay_step[1]) for p in paths]


def window_map(path, rows):
    """Transmitted symbol and guard-centering offset r of every window."""
    result = {}
    if not path.exists():
        return result
    useful = np.array([r["useful_start"] for r in rows])
    for line in path.read_text().split("\n"):
        fields = line.split()
        if len(fields) >= 6:
            tx = int(np.argmin(np.abs(useful - float(fields[2]))))
            result[int(fields[0])] = (tx, int(fields[5]) / 4096.0)
    return result


def timing_errors(fft, windows, symbols, paths, sc, loop_set_point):
    """Window start minus the set-point for every tracked FFT symbol.

    The set-point is either the centre of the ISI-free region or the loop's
    own, half a guard before the strongest path moved by the r of the window.
    """
    errors = {}
    for number, (index, carriers, state, r_latched) in sorted(fft.items()):
        if state < 3 or number not in windows or windows[number][0] >= len(symbols):
            continue
        tx, r = windows[number]
        if r_latched is not None:
            r = r_latched
        sym = symbols[tx]
        here = moved(paths, sym, sc)
        if loop_set_point:
            strongest = max(here, key=lambda p: p.gain_db)
            target = strongest.delay - ofdm.guard_len(sym.mode, sym.guard) / 2 - r
        else:
            target = set_point(sym, here)
        errors[number] = (sym.index, window_offset(index, carriers, sym, here) - target)
    return errors


def window_offset(index, carriers, sym, paths):
    """Window start minus the useful-part start of the zero-delay path."""
    n = ofdm.fft_size(sym.mode)
    f = ofdm.carrier_offsets(sym.mode)[index]
    channel = sum(10 ** (p.gain_db / 20) * np.exp(1j * p.phase)
                  * np.exp(-2j * np.pi * f * p.delay / n) for p in paths)
    ratio = carriers / (sym.carriers[index] * channel)
    step = np.angle(np.sum(ratio[1:] * np.conj(ratio[:-1])))
    return step * n / (2 * np.pi)


def set_point(sym, paths):
    """Centre of the ISI-free region relative to the useful-part start."""
    ng = ofdm.guard_len(sym.mode, sym.guard)
    delays = [p.delay for p in paths]
    return 0.5 * (min(delays) + max(delays) - ng)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dir")
    parser.add_argument("name")
    parser.add_argument("--scale", type=float, default=4096.0)
    parser.add_argument("--min-symbols", type=int, default=1)
    parser.add_argument("--after-lock", type=int, default=0,
                        help="symbols measured after the first output symbol")
    parser.add_argument("--model-margin", type=float, default=0.5)
    parser.add_argument("--no-mer", action="store_true", help="skip the MER comparisons")
    parser.add_argument("--allow-cut", action="store_true",
                        help="leave out packets cut short by a reset")
    parser.add_argument("--perfect-margin", type=float, default=None)
    parser.add_argument("--rms-timing", type=float, default=None)
    parser.add_argument("--lock-within", type=float, default=None)
    parser.add_argument("--step-symbol", type=int, default=None)
    parser.add_argument("--step", type=float, default=None)
    args = parser.parse_args()
    out = pathlib.Path(args.dir)
    failures = []

    log = (out / "sim.log").read_text() if (out / "sim.log").exists() else ""
    if not re.search(r"^SIM CHECKS PASSED", log, re.M):
        failures.append("simulation checks did not pass")

    with open(out / "model.pkl", "rb") as f:
        model = pickle.load(f)
    sc = model["scenario"]
    symbols = model["symbols"]
    paths = significant(sc.paths, sc.gc_threshold)

    packets, order = read_stream(out / "stream.txt", args.scale)
    mapping = map_symbols(packets, order, symbols)
    measured = list(range(len(order)))[:args.after_lock] if args.after_lock else \
        list(range(len(order)))
    if len(measured) < max(args.min_symbols, args.after_lock):
        failures.append(f"{len(measured)} output symbols, "
                        f"{max(args.min_symbols, args.after_lock)} needed")

    # MER of the design, the model and the perfect receiver on the same symbols
    useful = np.array([r["useful_start"] for r in model["rows"]])
    model_by_tx = {}
    for w in model["windows"]:
        if w.output:
            model_by_tx[int(np.argmin(np.abs(useful - w.start_adc)))] = w
    ideal_by_tx = {r["index"]: r for r in model["ideal"]}
    sums = {"design": [0.0, 0.0], "model": [0.0, 0.0], "perfect": [0.0, 0.0]}
    compared = 0
    for position in measured:
        number = order[position]
        tx = mapping[position]
        if tx >= len(symbols):
            failures.append(f"symbol {number} maps outside the stimulus")
            continue
        sym = symbols[tx]
        data = sym.kind == 0
        got = packets[position]
        if got.size != sym.carriers.size:
            if args.allow_cut and got.size < sym.carriers.size:
                print(f"symbol {number} cut after {got.size} carriers, left out")
            else:
                failures.append(f"symbol {number} has {got.size} carriers")
            continue
        if tx not in model_by_tx or tx not in ideal_by_tx:
            continue
        compared += 1
        for key, value in (("design", got), ("model", model_by_tx[tx].carriers),
                           ("perfect", ideal_by_tx[tx]["carriers"])):
            sums[key][0] += np.sum(np.abs(sym.carriers[data]) ** 2)
            sums[key][1] += np.sum(np.abs(value[data] - sym.carriers[data]) ** 2)
    mer = {k: 10 * np.log10(v[0] / v[1]) if v[1] > 0 else float("nan") for k, v in sums.items()}
    print(f"{args.name}: {len(order)} output symbols, {compared} compared with the model")
    print(f"MER design {mer['design']:.2f} dB, model {mer['model']:.2f} dB, "
          f"perfect receiver {mer['perfect']:.2f} dB")
    if args.no_mer:
        pass
    elif compared == 0:
        failures.append("no output symbol could be compared with the model")
    else:
        if not mer["design"] >= mer["model"] - args.model_margin:
            failures.append(f"MER {mer['design']:.2f} dB more than {args.model_margin} dB "
                            f"below the model")
        if args.perfect_margin is not None and \
                not mer["design"] >= mer["perfect"] - args.perfect_margin:
            failures.append(f"MER {mer['design']:.2f} dB more than {args.perfect_margin} dB "
                            f"below the perfect receiver")

    # Timing error of the locked windows
    fft = read_fft(out / "fft.txt") if args.rms_timing or args.step else {}
    windows = window_map(out / "windows.txt", model["rows"])
    timing = timing_errors(fft, windows, symbols, paths, sc, True)
    centred = timing_errors(fft, windows, symbols, paths, sc, False)
    if args.rms_timing is not None:
        errors = [timing[order[p]][1] for p in measured if order[p] in timing]
        if not errors:
            failures.append("no FFT output to measure the timing error")
        else:
            rms = float(np.sqrt(np.mean(np.square(errors))))
            print(f"RMS timing error {rms:.4f} samples over {len(errors)} symbols, "
                  f"mean {np.mean(errors):+.4f}, against the loop set-point")
            centre = [centred[order[p]][1] for p in measured if order[p] in centred]
            print(f"RMS distance from the ISI-free centre {np.sqrt(np.mean(np.square(centre))):.4f} "
                  f"samples, mean {np.mean(centre):+.4f}")
            if not rms < args.rms_timing:
                failures.append(f"RMS timing error {rms:.4f} samples, limit {args.rms_timing}")

    # Settling after a delay step
    if args.step is not None:
        after = sorted((tx - args.step_symbol, e) for tx, e in timing.values()
                       if tx >= args.step_symbol)
        for k, e in after:
            print(f"step response: symbol {k:+3d} error {e:+8.3f} samples")
        late = [e for k, e in after if k >= 10]
        sign = 1.0 if args.step > 0 else -1.0
        overshoot = max([sign * e for _, e in after] + [0.0]) / abs(args.step)
        if not after or not late:
            failures.append("too few tracked symbols after the step")
        else:
            if max(abs(e) for e in late) >= 1.0:
                failures.append("error not within one sample 10 symbols after the step")
            if overshoot >= 0.25:
                failures.append(f"overshoot {100 * overshoot:.1f}% of the step")

    # Lock time from the first sample
    if args.lock_within is not None:
        found = re.search(r"top: LOCKED at ADC sample (\d+), mode (\d) guard (\d)", log)
        if not found:
            failures.append("never locked")
        else:
            sample, mode, guard = (int(x) for x in found.groups())
            period = 8 * (ofdm.fft_size(sc.mode) + ofdm.guard_len(sc.mode, sc.guard))
            print(f"locked after {sample / period:.2f} symbols in mode {mode} guard {guard}")
            if (mode, guard) != (sc.mode, sc.guard):
                failures.append(f"locked on mode {mode} guard {guard}")
            if sample / period > args.lock_within:
                failures.append(f"lock after {sample / period:.2f} symbols")

    for f in failures:
        print("FAIL:", f)
    if failures:
        print(f"TEST FAILED {args.name}")
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
