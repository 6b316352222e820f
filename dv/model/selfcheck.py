#!/usr/bin/env python3
# =============================================================================
# selfcheck.py : model self-check on clean signals
# =============================================================================
import pathlib
import subprocess
import sys
import tempfile

import numpy as np

from jcsmodel import ofdm, perfect, signal, sync
from jcsmodel.equalizer import mer_db

PERFECT_MIN_DB = 35.0
LOCKED_MIN_DB = 30.0
RMS_TIMING_MAX = 1.0 / 16
SETTLE = 4  # output symbols left out while the loops settle


def true_error(window, truth):
    """Window start minus the half-guard set-point, Fs samples."""
    rows = truth["rows"]
    useful = np.array([r["useful_start"] for r in rows])
    index = int(np.argmin(np.abs(useful - window.start_adc)))
    scale = signal.OVERSAMPLE * (1 + truth["eps"])
    return index, (window.start_adc - useful[index]) / scale + rows[index]["ng"] / 2


def check_perfect(failures):
    cases = [
        signal.Scenario(mode=0, guard=1, symbols=12, seed=3, ppm=10, cfo=2.3),
        signal.Scenario(mode=2, guard=1, symbols=7, seed=4, ppm=-20, cfo=-5.6,
                        paths=[signal.Path(0, 0), signal.Path(60, -6, 1.0)]),
    ]
    for sc in cases:
        adc, truth = signal.generate(sc)
        mer = perfect.run_mer(perfect.perfect_receiver(adc[0], truth))
        print(f"perfect receiver, mode {sc.mode} guard {sc.guard}: MER {mer:.1f} dB")
        if not mer > PERFECT_MIN_DB:
            failures.append(f"perfect receiver MER {mer:.1f} dB in mode {sc.mode}")


def check_lock(failures):
    cases = [
        signal.Scenario(mode=0, guard=1, symbols=28, seed=5, ppm=20, cfo=7.4),
        signal.Scenario(mode=1, guard=3, symbols=26, seed=6, ppm=-20, cfo=-3.7),
    ]
    for sc in cases:
        adc, truth = signal.generate(sc)
        model = sync.SyncModel(adc[0])
        windows = model.run()
        if model.acquired is None:
            failures.append(f"no acquisition in mode {sc.mode} guard {sc.guard}")
            continue
        _, mode, guard = model.acquired
        locked = [w for w in windows if w.state == sync.LOCKED]
        out = [w for w in windows if w.output]
        print(f"model, mode {sc.mode} guard {sc.guard}: found mode {mode} guard {guard}, "
              f"locked at window {locked[0].number if locked else None}, "
              f"{len(out)} symbols out")
        if (mode, guard) != (sc.mode, sc.guard) or len(out) <= SETTLE:
            failures.append(f"model did not lock in mode {sc.mode} guard {sc.guard}")
            continue
        mers, errors = [], []
        for w in out[SETTLE:]:
            index, error = true_error(w, truth)
            sym = truth["symbols"][index]
            data = sym.kind == 0
            mers.append(mer_db(w.carriers[data], sym.carriers[data]))
            errors.append(error)
        mer = float(np.mean(mers))
        rms = float(np.sqrt(np.mean(np.square(errors))))
        print(f"  after {SETTLE} symbols: MER {mer:.1f} dB, RMS timing error {rms:.4f} samples")
        if not mer > LOCKED_MIN_DB:
            failures.append(f"locked model MER {mer:.1f} dB in mode {sc.mode}")
        if not rms < RMS_TIMING_MAX:
            failures.append(f"locked model RMS timing error {rms:.4f} in mode {sc.mode}")


def check_pilots(failures):
    committed = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "pilot_default.hex"
    with tempfile.TemporaryDirectory() as tmp:
        fresh = pathlib.Path(tmp) / "pilot.hex"
        subprocess.run([sys.executable, str(pathlib.Path(__file__).with_name("gen_cases.py")),
                        str(fresh)], check=True, capture_output=True)
        if not committed.exists() or fresh.read_text() != committed.read_text():
            failures.append("dv/tests/cases/pilot_default.hex differs from its generator")
    cfg = ofdm.default_pilot_config()
    for mode in range(3):
        table = cfg.cp[mode]
        if table.size > (64 << mode) or np.any(table % cfg.shift == 0):
            failures.append(f"continual-pilot table of mode {mode} is invalid")
        count = int(ofdm.sp_mask(cfg, mode, 0).sum())
        if count != 117 * (1 << mode) + 1:
            failures.append(f"mode {mode} symbol 0 has {count} scattered pilots")


def main():
    failures = []
    check_pilots(failures)
    check_perfect(failures)
    check_lock(failures)
    for f in failures:
        print("FAIL:", f)
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED model_selfcheck")
    return 0


if __name__ == "__main__":
    sys.exit(main())
