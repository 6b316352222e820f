#!/usr/bin/env python3
# =============================================================================
# loopback.py : run checks of check_top.py on the model's own output
# =============================================================================
import pathlib
import subprocess
import sys
import tempfile

import numpy as np

from jcsmodel import scenarios, signal, sync

HERE = pathlib.Path(__file__).resolve().parent


def write_run(out, windows, noise=0.0, seed=0):
    """Files as the testbench writes them, with the model in the design's place."""
    rng = np.random.default_rng(seed)
    with open(out / "fft.txt", "w") as f:
        for w in windows:
            for k, c in enumerate(w.raw):
                f.write(f"{w.number} 0 {k} {int(round(c.real * 1000))} "
                        f"{int(round(c.imag * 1000))} 0 {w.state} {int(round(w.r * 4096))}\n")
    with open(out / "windows.txt", "w") as f:
        for w in windows:
            f.write(f"{w.number} {w.state} {w.start_adc:.1f} {w.shift} 0 "
                    f"{int(round(w.r * 4096))}\n")
    with open(out / "timing.txt", "w") as f:
        for w in windows:
            f.write(f"{w.number} {w.state} {w.start_adc:.5f} {int(round(w.r * 4096))} 0\n")
    with open(out / "stream.txt", "w") as f:
        for w in windows:
            if not w.output:
                continue
            got = w.carriers + noise * (rng.standard_normal(w.carriers.size)
                                        + 1j * rng.standard_normal(w.carriers.size))
            for k, c in enumerate(got):
                f.write(f"{w.number} {k} {int(round(c.real * 4096))} "
                        f"{int(round(c.imag * 4096))} 0 0 0\n")
    (out / "sim.log").write_text("SIM CHECKS PASSED loopback\n")


def check(out, options):
    command = [sys.executable, str(HERE / "check_top.py"), str(out), "loopback"] + options
    result = subprocess.run(command, capture_output=True, text=True)
    print(result.stdout.strip())
    return result.returncode == 0


def main():
    failures = []
    with tempfile.TemporaryDirectory() as tmp:
        out = pathlib.Path(tmp)
        subprocess.run([sys.executable, str(HERE / "gen_signal.py"), "stream", str(out)],
                       check=True, capture_output=True)
        sc, settings = scenarios.lookup("stream")
        adc, _ = signal.generate(sc)
        model = sync.SyncModel(adc[0], settings=settings)
        model.keep_raw = True
        windows = model.run()
        options = ["--scale", "4096", "--min-symbols", "8", "--rms-timing", "0.0625"]

        write_run(out, windows)
        if not check(out, options):
            failures.append("the model's own output does not pass")

        write_run(out, windows, noise=0.02)
        if check(out, options):
            failures.append("output with added noise passes the MER comparison")

    for f in failures:
        print("FAIL:", f)
    if failures:
        print("TEST FAILED model_loopback")
        return 1
    print("TEST PASSED model_loopback")
    return 0


if __name__ == "__main__":
    sys.exit(main())
