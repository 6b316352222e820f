#!/usr/bin/env python3
# =============================================================================
# check_d.py : variant D run, CSI against the combined channel power
# =============================================================================
import argparse
import pathlib
import pickle
import re
import sys

import numpy as np

from check_top import map_symbols, read_timing, rms, true_timing
from jcsmodel import ofdm

# CSI is compared on carriers whose design value lies in this range, away from
# the coarse steps at the bottom and from saturation.
CSI_LOW = 16
CSI_HIGH = 4095

# RMS spread of design CSI over the model's combined channel power, after one
# common scale is removed. The two channel estimates differ only by noise.
CSI_SPREAD_DB = 1.0

# Use case 1 figures: MER against the model of the same algorithm and the
# ideal maximal-ratio receiver, RMS timing error in Fs samples
UC1_MODEL_DB = 0.5
UC1_IDEAL_DB = 1.5
UC1_RMS_TIMING = 1.0 / 16


def read_beats(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    packets, order = {}, []
    if data.size == 0:
        return packets, order
    starts = np.flatnonzero(data[:, 1] == 0)
    for a, b in zip(starts, list(starts[1:]) + [len(data)]):
        packets[len(order)] = data[a:b]
        order.append(int(data[a, 0]))
    return packets, order


def run_mer(pairs):
    """MER over (received, transmitted) pairs of data carriers."""
    signal = sum(np.sum(np.abs(sent) ** 2) for _, sent in pairs)
    error = sum(np.sum(np.abs(got - sent) ** 2) for got, sent in pairs)
    return 10 * np.log10(signal / error) if pairs and error > 0 else float("nan")


def use_case_1(out, model, carriers, order, mapping, count, failures):
    """Use case 1 figures over the first count output symbols of design and model."""
    symbols = model["symbols"]
    useful = np.array([r["useful_start"] for r in model["rows"]])
    design_tx = [mapping[p] for p in range(len(order))][:count]
    model_out = [(int(np.argmin(np.abs(useful - w.start_adc))), w)
                 for w in model["windows"] if w.output][:count]
    ideal = {r["index"]: r for r in model["ideal"]}
    if len(design_tx) < count or len(model_out) < count:
        failures.append(f"use case 1 needs {count} output symbols, the design has "
                        f"{len(design_tx)} and the model {len(model_out)}")
        return
    data = [symbols[tx].kind == 0 for tx in design_tx]
    design = run_mer([(carriers[p][d], symbols[tx].carriers[d])
                      for p, (tx, d) in enumerate(zip(design_tx, data))])
    reference = run_mer([(w.carriers[symbols[tx].kind == 0],
                          symbols[tx].carriers[symbols[tx].kind == 0]) for tx, w in model_out])
    missing = [tx for tx in design_tx if tx not in ideal]
    best = run_mer([(ideal[tx]["carriers"][d], symbols[tx].carriers[d])
                    for tx, d in zip(design_tx, data) if tx in ideal])
    print(f"use case 1 over {count} symbols from the first output symbol: design "
          f"{design:.2f} dB from transmitted symbol {design_tx[0]}, model {reference:.2f} dB "
          f"from {model_out[0][0]}, ideal maximal-ratio receiver {best:.2f} dB")
    if missing:
        failures.append(f"ideal receiver has no result for transmitted symbols {missing}")
    if not design >= reference - UC1_MODEL_DB:
        failures.append(f"MER {design:.2f} dB more than {UC1_MODEL_DB} dB below the model")
    if not design >= best - UC1_IDEAL_DB:
        failures.append(f"MER {design:.2f} dB more than {UC1_IDEAL_DB} dB below the ideal "
                        f"maximal-ratio receiver")

    monitor = true_timing(read_timing(out / "timing.txt"), model["rows"], model["eps"])
    errors = [monitor[tx]["loop"] for tx in design_tx if tx in monitor]
    if len(errors) < count:
        failures.append(f"window records for {len(errors)} of the {count} symbols")
    print(f"use case 1 RMS timing error {rms(errors):.4f} samples over {len(errors)} symbols")
    if not rms(errors) < UC1_RMS_TIMING:
        failures.append(f"RMS timing error {rms(errors):.4f} samples, limit {UC1_RMS_TIMING}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dir")
    parser.add_argument("name")
    parser.add_argument("--guard-within", type=float, default=None,
                        help="symbols from a guard change to lock on the new guard")
    args = parser.parse_args()
    out = pathlib.Path(args.dir)
    failures = []

    with open(out / "model.pkl", "rb") as f:
        model = pickle.load(f)
    symbols = model["symbols"]
    useful = np.array([r["useful_start"] for r in model["rows"]])
    by_tx = {}
    for w in model["windows"]:
        if w.output:
            by_tx[int(np.argmin(np.abs(useful - w.start_adc)))] = w

    beats, order = read_beats(out / "stream.txt")
    carriers = {p: (b[:, 2] + 1j * b[:, 3]) / 4096.0 for p, b in beats.items()}
    mapping = map_symbols(carriers, order, symbols)

    # After a guard change the model's windows are not the design's, so CSI is
    # compared only before it.
    change = getattr(model["scenario"], "guard_change", None)
    last_tx = change[0] if change else len(symbols)
    ratios = []
    for position, rows in beats.items():
        tx = mapping[position]
        w = by_tx.get(tx) if tx < last_tx else None
        if w is None or w.csi is None or rows.shape[0] != w.csi.size:
            continue
        csi = rows[:, 4].astype(float)
        keep = (csi >= CSI_LOW) & (csi < CSI_HIGH) & (w.csi > 0)
        ratios.append(10 * np.log10(csi[keep] / w.csi[keep]))
    if not ratios:
        failures.append("no output symbol with CSI to compare with the model")
    else:
        ratio = np.concatenate(ratios)
        scale = float(np.median(ratio))
        spread = float(np.sqrt(np.mean((ratio - scale) ** 2)))
        print(f"CSI over the model's combined power: {scale:+.2f} dB, spread {spread:.2f} dB "
              f"RMS over {ratio.size} carriers of {len(ratios)} symbols")
        if not spread < CSI_SPREAD_DB:
            failures.append(f"CSI spread {spread:.2f} dB, limit {CSI_SPREAD_DB} dB")

    # The first packet, and every packet after a gap in the symbol numbers,
    # follows a drop or a restart and carries the flag.
    gaps = [p for p, n in enumerate(order) if p == 0 or n != (order[p - 1] + 1) & 0xFFFF]
    for p in gaps:
        if not beats[p][0, 6]:
            failures.append(f"symbol {order[p]} follows a drop or starts the run and is not "
                            f"flagged")
    if order:
        print(f"{len(gaps)} packets after a gap or at the start checked for the flag")

    # Use case 1 figures over the symbols from the first output symbol
    judged = getattr(model["scenario"], "judged", 0)
    if judged:
        use_case_1(out, model, carriers, order, mapping, judged, failures)

    # First symbol of every configuration generation of the model
    design_tx = {mapping[p]: rows for p, rows in beats.items()}
    previous = None
    flagged = 0
    for w in model["windows"]:
        generation = getattr(w, "generation", 0)
        tx = int(np.argmin(np.abs(useful - w.start_adc)))
        if previous is not None and generation != previous and tx in design_tx:
            flagged += 1
            if not design_tx[tx][0, 6]:
                failures.append(f"transmitted symbol {tx}, first of generation {generation}, "
                                f"is not flagged")
        previous = generation
    if previous:
        print(f"{flagged} first symbols of a new generation checked for the flag")

    # Reacquisition after the broadcaster's guard change
    if args.guard_within is not None:
        sc = model["scenario"]
        symbol, guard = sc.guard_change
        row = model["rows"][symbol]
        period = 8 * (ofdm.fft_size(sc.mode) + ofdm.guard_len(sc.mode, guard))
        log = (out / "sim.log").read_text()
        locks = [(int(s), int(m), int(g)) for s, m, g in
                 re.findall(r"top: LOCKED at ADC sample (\d+), mode (\d) guard (\d)", log)]
        late = [s for s, m, g in locks if s > row["guard_start"] and g == guard]
        if not late:
            failures.append(f"never locked on guard {guard} after the change")
        else:
            symbols = (late[0] - row["guard_start"]) / period
            print(f"locked on guard {guard} {symbols:.2f} symbols after the change")
            if symbols > args.guard_within:
                failures.append(f"guard change reacquired after {symbols:.2f} symbols, "
                                f"limit {args.guard_within}")

    for f in failures:
        print("FAIL:", f)
    if failures:
        print(f"TEST FAILED {args.name}")
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
