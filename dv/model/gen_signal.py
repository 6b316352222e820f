#!/usr/bin/env python3
# =============================================================================
# gen_signal.py : stimulus, truth and model results for one test
# =============================================================================
import argparse
import pathlib
import pickle

import numpy as np

from jcsmodel import combine, ofdm, perfect, scenarios, signal, sync


def model_by_symbol(windows, truth):
    """Output symbols of the model, keyed by transmitted symbol index."""
    useful = np.array([r["useful_start"] for r in truth["rows"]])
    result = {}
    for w in windows:
        if not w.output:
            continue
        index = int(np.argmin(np.abs(useful - w.start_adc)))
        result[index] = w
    return result


def write_expected(path, truth, model, ideal):
    with open(path, "w") as f:
        for sym in truth["symbols"]:
            m = model.get(sym.index)
            f.write(f"S {sym.index} {sym.mode} {sym.guard} {sym.carriers.size} "
                    f"{int(m is not None)}\n")
            got = m.carriers if m is not None else np.zeros(sym.carriers.size)
            lines = [f"{k} {x.real:.6f} {x.imag:.6f} {y.real:.6f} {y.imag:.6f}"
                     for k, x, y in zip(sym.kind, sym.carriers, got)]
            f.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("out")
    parser.add_argument("--no-model", action="store_true")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    sc, settings = scenarios.lookup(args.name)
    adc, truth = signal.generate(sc)
    if sc.branches > 1:
        adc = combine.branch_inputs(sc, adc)
    for b, samples in enumerate(adc):
        signal.write_adc(out / f"adc_b{b}.hex", samples)
    signal.write_truth(out / "truth.txt", truth)

    # Pilot configuration of the scenario, loaded by the testbench and the model
    cfg = signal.pilot_config(sc)
    if sc.pilots is not None:
        ofdm.write_pilot_file(out / "pilots.hex", cfg, "dv/model/gen_signal.py")

    windows, ideal, acquired = [], [], None
    if not args.no_model:
        dual = isinstance(sc, combine.DualScenario)
        if dual:
            model = combine.DualModel(adc, sc, truth, cfg=cfg, settings=settings)
        else:
            model = sync.SyncModel(adc[0], cfg=cfg, settings=settings)
        windows = model.run()
        acquired = model.acquired
        ideal = perfect.ideal_mrc(adc[:sc.branches], truth, cfg)
    by_symbol = model_by_symbol(windows, truth)
    write_expected(out / "expected.txt", truth, by_symbol, ideal)

    with open(out / "model.pkl", "wb") as f:
        pickle.dump(dict(scenario=sc, settings=settings, windows=windows,
                         acquired=acquired, ideal=ideal, symbols=truth["symbols"],
                         rows=truth["rows"], t0=truth["t0"], eps=truth["eps"],
                         true_word=truth["true_word"]), f)

    with open(out / "plusargs", "w") as f:
        f.write(f"+adc0={out}/adc_b0.hex\n")
        if len(adc) > 1:
            f.write(f"+adc1={out}/adc_b1.hex\n")
        f.write("".join(line + "\n" for line in combine.plusargs(sc, truth, out)))
        f.write(f"+truth={out}/truth.txt\n+expected={out}/expected.txt\n")
        f.write(f"+stream={out}/stream.txt\n+fftdump={out}/fft.txt\n")
        f.write(f"+timingdump={out}/timing.txt\n+sampledump={out}/samples.txt\n")
        if sc.pilots is not None:
            f.write(f"+pilots={out}/pilots.hex\n")
        f.write(f"+hold={int(settings.hold_window)}\n")
        f.write(f"+mode={sc.mode}\n+guard={sc.guard}\n")
        if sc.guard_change is not None:
            row = truth["rows"][sc.guard_change[0]]
            f.write(f"+change_sample={max(0, int(row['guard_start']))}\n")

    print(f"{args.name}: {adc[0].size} ADC samples per branch, "
          f"{len(truth['rows'])} symbols, model acquired {acquired}, "
          f"{len(by_symbol)} model output symbols, "
          f"perfect MER {perfect.run_mer(ideal):.2f} dB")


if __name__ == "__main__":
    main()
