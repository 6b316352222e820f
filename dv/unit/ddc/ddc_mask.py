#!/usr/bin/env python3
# =============================================================================
# ddc_mask.py : jcs_ddc filter responses against the specified masks
# =============================================================================
"""Usage: ddc_mask.py <coefficient package>"""
import sys

import numpy as np
from scipy import signal

sys.dont_write_bytecode = True
from ddc_model import full_taps, read_package  # noqa: E402

FS = 8.126984127e6
PASS_EDGE = 2.79e6
FOLD_EDGE = 5.34e6
IF_MIN = 1.18 * FS
IF_MAX = 2.82 * FS

# Mask figures, dB
RIPPLE_STAGE = 0.05
RIPPLE_CASCADE = 0.1
STOP_FIR1 = 75.0
STOP_FIR2 = 70.0
STOP_CASCADE = 70.0
STOP_IMAGE = 75.0
FARROW_DROOP = 0.3

POINTS = 1 << 15


def response_db(taps, rate, freqs):
    _, h = signal.freqz(taps, worN=freqs, fs=rate)
    return 20 * np.log10(np.maximum(np.abs(h), 1e-12))


def catmull_rom_db(mu, freq, rate):
    """Response of the interpolator at fractional position mu."""
    w = 2 * np.pi * freq / rate
    taps = [(-mu ** 3 + 2 * mu ** 2 - mu) / 2, (3 * mu ** 3 - 5 * mu ** 2 + 2) / 2,
            (-3 * mu ** 3 + 4 * mu ** 2 + mu) / 2, (mu ** 3 - mu ** 2) / 2]
    h = sum(t * np.exp(-1j * w * (k - 1 - mu)) for k, t in enumerate(taps))
    return 20 * np.log10(abs(h))


def main(package):
    tables, frac = read_package(package)
    h1 = full_taps(tables["FIR1_COEF"]) / 2.0 ** frac
    h2 = full_taps(tables["FIR2_COEF"]) / 2.0 ** frac
    failures = []

    def check(name, value, limit, kind):
        good = value <= limit if kind == "max" else value >= limit
        print(f"{name:48s} {value:9.3f} dB  ({kind} {limit})  {'ok' if good else 'FAIL'}")
        if not good:
            failures.append(name)

    print(f"first decimator {len(h1)} taps, second {len(h2)} taps, coefficients 2^-{frac}")

    # stage masks
    band = np.linspace(0, PASS_EDGE, POINTS)
    r1 = response_db(h1, 8 * FS, band)
    r2 = response_db(h2, 4 * FS, band)
    check("first decimator passband deviation", np.max(np.abs(r1)), RIPPLE_STAGE, "max")
    check("second decimator passband deviation", np.max(np.abs(r2)), RIPPLE_STAGE, "max")
    check("cascade passband deviation", np.max(np.abs(r1 + r2)), RIPPLE_CASCADE, "max")

    stop1 = -np.max(response_db(h1, 8 * FS, np.linspace(2 * FS, 4 * FS, POINTS)))
    stop2 = -np.max(response_db(h2, 4 * FS, np.linspace(FOLD_EDGE, 2 * FS, POINTS)))
    check("first decimator stopband, 2 Fs to 4 Fs", stop1, STOP_FIR1, "min")
    check("second decimator stopband, 5.34 MHz to 2 Fs", stop2, STOP_FIR2, "min")

    # every input frequency that lands in the protected bands at 2 Fs
    freqs = np.linspace(0, 4 * FS, 1 << 18)
    cascade = response_db(h1, 8 * FS, freqs) + response_db(h2, 4 * FS, freqs)
    alias = np.abs(((freqs + FS) % (2 * FS)) - FS)
    protected = (alias <= PASS_EDGE) | (alias >= FOLD_EDGE)
    worst = -np.max(cascade[protected & (freqs > PASS_EDGE)])
    check("cascade rejection into the protected bands", worst, STOP_CASCADE, "min")

    # mixer image at -2 IF, inside the first decimator's stopband
    for if_hz in (IF_MIN, 1.5 * FS, IF_MAX):
        centre = abs(((2 * if_hz + 4 * FS) % (8 * FS)) - 4 * FS)
        image = np.linspace(centre - PASS_EDGE, centre + PASS_EDGE, 4096)
        inside = np.min(image) >= 2 * FS and np.max(image) <= 4 * FS
        worst = -np.max(response_db(h1, 8 * FS, image)) if inside else 0.0
        check(f"mixer image rejection, first decimator, IF {if_hz / FS:.2f} Fs", worst,
              STOP_IMAGE, "min")

    # interpolator droop at the band edge
    droop = -min(catmull_rom_db(mu, PASS_EDGE, 2 * FS) for mu in np.linspace(0, 1, 65))
    check("Farrow droop at 2.79 MHz, worst position", droop, FARROW_DROOP, "max")

    if failures:
        print(f"TEST FAILED: ddc_mask, {len(failures)} figures outside the mask")
        sys.exit(1)
    print("TEST PASSED: ddc_mask")


if __name__ == "__main__":
    main(sys.argv[1])
