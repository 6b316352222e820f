# Jocassee-OFDM

Jocassee-OFDM is an ISDB-T synchronization and equalization front end in
SystemVerilog. It takes 12-bit real IF samples at 8 Fs from one or two antenna
branches and delivers equalized carriers with channel-state weights on a 64-bit
AXI4-Stream port, for the 2K, 4K and 8K modes and all four guard intervals.
Mode and guard are found blindly, and timing and carrier are tracked in closed
loops that act in the time domain. One clock at 48 Fs (390.1 MHz) runs the
whole block, including the APB4 register port and the stream.

```
 adc[b] --> jcs_ddc[b] --Fs samples--> jcs_acq --windows, descriptors--> jcs_fft
              ^   ^                                                        |
              |   |     NCO word, rate, phase step,        errors          v carriers
              |   +---- window shift <--------- jcs_loop <---------- jcs_pilot --> jcs_eq --> AXI4-Stream
              |                                                                      |
              +--- configuration, commits --- jcs_csr <--> APB4, irq    jcs_fft <----+ grid channel
```

## Features

- 32-bit NCO and complex mixer, two decimating FIRs from 8 Fs to 2 Fs, and a
  cubic Farrow resampler to Fs with a rate word, phase steps of 1/4096 sample,
  and sample skip and repeat (jcs_ddc, one per branch).
- Guard-interval autocorrelation at lags of 2048, 4096 and 8192 from one
  single-port delay memory, running sums for all twelve mode and guard pairs,
  adaptive threshold, confirmation, peak-position averaging and the fractional
  carrier offset; the window generator and symbol descriptors (jcs_acq).
- Memory-based radix-2 FFT for 2K, 4K and 8K with one butterfly per cycle,
  block floating point and rotating buffers shared by both branches, plus the
  2048-point inverse transform of the delay profile (jcs_fft).
- Scattered- and continual-pilot extraction from firmware tables, 18-bit
  CORDIC, timing error from the pilot phase slope with least-squares weights,
  integer carrier-offset search, pattern-phase detection, window-offset
  rotation and the delay-profile scanner (jcs_pilot).
- Synchronization state machine, timing controller with proportional,
  differential and Smith-predictor terms, PI carrier loop, two gain sets with
  bumpless switching, lock detectors and guard centering (jcs_loop).
- Pilot store, time and frequency interpolation, one-tap equalizer by
  reciprocal, CSI, maximal-ratio combining in variant D and a one-symbol output
  buffer with whole-symbol drops (jcs_eq).
- APB4 registers with a shadow bank committed at symbol boundaries, a checking
  sequencer, rotating pilot-table banks, counters and interrupts (jcs_csr).

Variant S (rtl/jcs_s.f) has one branch and variant D (rtl/jcs_d.f) two, from
one source tree through the parameter BRANCHES of the top level jcs_ofdm.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | package, interfaces, RAM wrappers, one folder per unit, top level, file lists, lint waivers |
| dv/ | unit testbenches (dv/unit), top-level testbench (dv/tb), bound checkers (dv/checkers), NumPy model (dv/model), mutant table (dv/mutants), test inputs (dv/tests/cases) |
| doc/ | datasheet in reStructuredText, starting at doc/index.rst; interface.rst and registers.rst specify the ports and registers |
| sw/ | C register header jcs_regs.h |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |

## Build and test

The test command is `make lint elab test formal mutants`, which .ci/run calls after
installing the Python packages. It needs Verilator 5.052, slang, Yosys with
read_slang, GNU make, g++ and Python 3.11 with NumPy and SciPy.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both variants; waivers in rtl/lint with their reasons |
| make elab | Yosys read_slang on both variants; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| make test | every unit and top-level test as parallel fixed-seed jobs; prints `N passed, N failed` |
| make mutants | the mutant table's faults, each on a copy, against its unit's tests |
| make top-acceptance | the full use-case runs (outside CI) |
| make synth, make pnr | OpenROAD flow on ASAP7, VARIANT=s or d (outside CI) |

## Measured results

The table gives the figures measured so far, each with the make target that
measured it. Use case 3 was measured with make top-uc3 before the loop change
of this release (doc/acceptance.rst). Use cases 1 and 4 were measured again
after it with make run-top_uc1_pos, run-top_uc1_neg and run-top_uc4.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER, mode 3 guard 1/8, window held, static two-path channel | the model's within 0.5 dB | 25.94 dB, model 25.94 dB, perfect receiver 25.95 dB | run-top_static_m3g8 |
| Use case 1, MER against the model (+20 / -20 ppm) | within 0.5 dB | +0.02 / -0.05 dB | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, MER against the perfect receiver | within 1.5 dB | -0.10 / -0.15 dB | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, RMS timing error | under 1/16 sample | 0.27 / 1.29 samples (missed) | run-top_uc1_pos, run-top_uc1_neg |
| Use case 3, LOCKED with the right mode and guard within 12 symbols at 5 dB | 95% of 72 trials | 57% (41 of 72), mode and guard right in all (missed) | top-uc3 |
| Use case 4, 40-sample step in mode 3 | within 1 sample in 10 symbols | 1.01 samples at 10 symbols (missed) | run-top_uc4 |
| Echo at 90% of guard 1/32, mode 1 | no locked window outside the ISI-free region | none outside, MER 25.77 dB, model 25.76 dB | run-top_echo_m1g32 |
| Step of 90% of the range, mode 2 guard 1/32 | within 1 sample in 10 symbols | pass both signs | run-top_range_pos, run-top_range_neg |
| Blind detection in jcs_acq alone, 12 pairs x 6 seeds at 5 dB | | 72 of 72, confirmed after 4.0 symbols on average | acq-sweep |
| First window of jcs_acq from Ng/2 into the guard, same trials | | mean -0.3, RMS 1.2, worst +7 samples | acq-sweep |
| Decimator passband deviation, stopband attenuation | as doc/ddc.rst | 0.054 dB, 76.7 dB | run-ddc_mask |
| FFT work per symbol, variant D, mode 1 guard 1/32 | 40% of the symbol | 40.7% (missed) | run-fft_d_b2b |
| Worst register-to-register slack, slow corner, synthesis | 0 ps or more at 2563 ps | +890 ps (jcs_eq) | synth, then syn/unit_timing.sh |
| Cells, variant S, synthesis | | 277,395 cells, 30 fakeram7_2048x39 macros | synth |

The timing figure is from synthesis with ideal clocks and no wires. No layout
has been completed.

## Known issues

The known-issues list is doc/known_issues.rst. In short, the closed loops do
not yet meet the timing-accuracy, lock-time and step targets of use cases 1, 3
and 4, the FFT's work per symbol in variant D is 40.7% against 40%, use case 2
and several synchronization corner cases have no test, and coverage, formal
proofs and layout were not run.
