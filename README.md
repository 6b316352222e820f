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
- Scattered- and continual-pilot extraction from firmware tables with a seed
  set per mode, 18-bit CORDIC, timing error from the pilot phase slope with
  least-squares weights, integer carrier-offset search summed over symbols
  with a margin, pattern-phase detection, rotation by the window's intended
  offset, branch weights from pilot coherence and the delay-profile scanner
  (jcs_pilot).
- Synchronization state machine with a time-out and a reacquisition exit in
  every acquisition state, type 2 timing controller with proportional,
  differential and Smith-predictor terms, PI carrier loop, two gain sets with
  bumpless switching, lock detectors and guard centering with the side of
  ambiguous paths taken from the guard correlation (jcs_loop).
- Pilot store turned by the window movement since each entry, time and
  frequency interpolation, one-tap equalizer by reciprocal, CSI with a
  committed scale, maximal-ratio combining of the coherent branches in variant
  D and a one-symbol output buffer with whole-symbol drops (jcs_eq).
- APB4 registers with a shadow bank committed at symbol boundaries, a checking
  sequencer, three rotating pilot-table banks packed in one macro, counters and
  interrupts (jcs_csr).

Variant S (rtl/jcs_s.f) has one branch and variant D (rtl/jcs_d.f) two, from
one source tree through the parameter BRANCHES of the top level jcs_ofdm.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | package, interfaces, RAM wrappers, one folder per unit, top level, file lists, lint waivers |
| dv/ | unit testbenches (dv/unit), top-level testbench (dv/tb), bound checkers (dv/checkers), NumPy model (dv/model), proofs (dv/formal), mutant table (dv/mutants), test inputs (dv/tests/cases) |
| doc/ | datasheet in reStructuredText, starting at doc/index.rst; interface.rst and registers.rst specify the ports and registers |
| sw/ | C register header jcs_regs.h |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |

## Build and test

The test command is `make lint elab test formal mutants`, which .ci/run calls
after installing the Python packages. It needs Verilator 5.052, slang, Yosys
with read_slang, SymbiYosys, GNU make, g++ and Python 3.11 with NumPy and
SciPy.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both variants; waivers in rtl/lint with their reasons |
| make elab | Yosys read_slang on both variants; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| make test | every unit test, the use-case figures at full size and every other top-level feature at a short size, as parallel fixed-seed jobs; prints `N passed, N failed` |
| make acceptance | the corner set, the echo-delay sweep and the repeats on the other sign, branch or variant; prints `N passed, N failed` (outside CI) |
| make formal | SymbiYosys proofs of eight properties: the commit sequencer and table engine of jcs_csr, the Farrow advance of jcs_ddc, the window spacing of jcs_acq, the collector accounting of jcs_fft, the carrier order of jcs_pilot, the actuator rule of jcs_loop and the output stream and accounting of jcs_eq (doc/verification.rst) |
| make mutants | the mutant table's faults, each on a copy, against its unit's tests |
| make coverage | line, branch and cover-point coverage per unit against 90%, unit tests and a short top-level set (outside CI, not run to its end on this tree) |
| make synth | Yosys synthesis and slow-corner OpenSTA on ASAP7, VARIANT=d (default) or s (outside CI) |
| make ram-map | macro tiling test of the RAM wrapper |
| make pnr UNIT=jcs_loop | the OpenROAD flow of one unit through routing, timed at both corners and checked by scripts/pnr_check (outside CI) |
| make gate-reset, make gate-top | the variant S netlist from X in Icarus, and in the top-level testbench in Verilator (outside CI) |

make test runs the use-case figures at full size in variant S: use case 1 at
+20 and -20 ppm (top_uc1_pos, top_uc1_neg), the 72 trials of use case 3
(top_uc3), use case 2 with the broadcaster's guard change (top_uc2,
top_uc2_guard) and use case 4 (top_uc4). It also runs the combining figures of
variant D at full size (top_d_mrc, top_d_uc1_pos, top_d_uc2). A run that
measures over a fixed number of symbols after LOCKED stops its ADC files a few
windows after that number (+end_after_lock), so a use case 3 trial ends two
windows after its lock. The other top-level tests check one feature or
invariant each on a short file, in variant S or D, and the requirements'
corner cases that are not part of the corner set run there too (top_range_pos,
top_shift_commit, top_cross_s_skip, top_cross_s_repeat, top_echo_m1g32,
top_stream, top_d_hold_m1, top_d_branch_drop).

make acceptance runs what CI leaves out: the synchronization corner set and
the echo-delay sweep (dv/tb/top_corner.mk), the variant D use case 1 runs at
-20 ppm and with a weak or noise-only second branch, the branch events and
reset test on the other branch or variant, top_range_neg, top_cross_d_skip,
top_cross_d_repeat and top_d_hold_m3. Both targets write their results to the
same folder, and a test of the known-issues list fails without failing the
target. CI runs neither make acceptance nor make coverage, make synth, make
pnr or make model.

CI must finish within 75 minutes on two cores. It was measured once, from a
clean clone with an empty HOME, as `taskset -c 0,1 env JOBS=2 .ci/run` on the
shared eight-core machine while other work kept its load at about 30, so the
two cores were shared and every figure is an upper bound. Lint and
elaboration ended after 7 minutes. The 16 simulator builds and the unit
tests ended after 57 minutes, of which the unit tests took 6 CPU-minutes.
After 77 minutes, 119 of the 148 tests of make test and none of the 72 use
case 3 trials had finished, using 20 CPU-minutes, and make formal and make
mutants had not started, so this measurement misses the limit. No eight-core run of this
split was made. Before the split, make test took 36 minutes on eight cores
with about 175 CPU-minutes of simulation, 51 of them in the use case 3 trials.
Under the same load a use case 3 trial took 17 CPU-seconds in mode 1 and a
variant S top-level feature run 35 to 126 CPU-seconds.

## Measured results

The table gives the figures measured for this release, each with the make
target that measured it. The use-case figures come from make test, and
doc/acceptance.rst gives them in detail. The section "Build and test" gives
the CI wall time.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Use case 1, variant S, RMS timing error against the truth (+20 / -20 ppm) | under 1/16 sample | 0.0101 / 0.0087 samples | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, variant S, MER against the model / the perfect receiver | within 0.5 dB / 1.5 dB | 20.87 / 20.85 dB against the model's 20.84 / 20.84 dB and the perfect receiver's 20.96 / 20.94 dB | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, variant D (+20 / -20 ppm) | as variant S | 25.10 / 25.07 dB against the model's 24.89 / 24.88 dB, RMS 0.0090 / 0.0092 samples | run-top_d_uc1_pos, run-top_d_uc1_neg |
| Use case 1, variant D, branch B noise only | as variant S | 20.83 dB, model 20.75 dB, perfect receiver 20.91 dB, RMS 0.0098 samples | run-top_d_uc1_noise |
| Use case 1, variant D, branch B 20 dB below A | as variant S | 19.48 dB against the model's 20.80 dB on the symbols both put out (missed) | run-top_d_uc1_low |
| Use case 2, reconfiguration under random backpressure (S / D) | each change at the next boundary and flagged | 12 / 14 landings, each at the next boundary with its first symbol flagged; MER 21.17 / 23.59 dB, model 21.17 / 23.57 dB | run-top_uc2, run-top_d_uc2 |
| Use case 2, guard change by the broadcaster | reacquired within 16 symbols | 14.1 symbols | run-top_uc2_guard |
| Use case 3, LOCKED with the right mode and guard within 12 symbols at 5 dB | 95% of 72 trials | 57 of 72 (79.2%), mode and guard right in all (missed) | run-top_uc3 |
| Use case 4, 40-sample step in mode 3 | within 1 sample in 10 symbols, overshoot under 25%, jumped symbols flagged | -0.015 samples, overshoot 0.25%, first window after the step not flagged (missed) | run-top_uc4 |
| Echo at 90% of guard 1/32, mode 1 | no locked window outside the ISI-free region | none outside, MER 25.59 dB, model 25.42 dB | run-top_echo_m1g32 |
| Guard 1/4, mode 3, echo 1600 samples after / 1131 before the strongest path | no locked window outside the ISI-free region | none outside | run-top_c_quarter_late, run-top_c_quarter_early |
| Steps of 90% of the range, mode 2 guard 1/32 and mode 1 | within 1 sample in 10 symbols | pass, both signs | run-top_range_pos, run-top_range_neg, run-top_c_step_m1_pos, run-top_c_step_m1_neg |
| First window of jcs_acq from the strongest path, 72 trials at 5 dB | | mean -0.3, RMS 1.2, worst +7 samples | acq-sweep |
| Decimator passband deviation, stopband attenuation | as doc/ddc.rst | 0.054 dB, 76.7 dB | run-ddc_mask |
| FFT work per symbol, variant D, mode 1 guard 1/32 | 40% of the symbol (plan) | 40.7% (missed), every result before the next window ends | run-fft_d_b2b |
| Line / branch coverage, lowest unit | 90% | 93.8% (jcs_loop) / 94.0% (jcs_eq) | coverage |
| Proofs | | commit sequencer and pilot-table engine proved, unbounded | formal |
| Mutants | 30 rows, at most two waived | 26 killed, 4 proved equivalent, none waived | mutants |
| Variant D synthesis: cells, area, macros | | 421,567 cells, 179,942 um2, 37 fakeram7_2048x39 | synth |
| Variant D worst setup slack, slow corner | 0 ps or more at 2563 ps | +826 ps (jcs_pilot), hold +22.3 ps | synth |
| Variant S synthesis | | 343,654 cells, 139,726 um2, 28 macros, +827 ps | synth VARIANT=s |
| Layout of jcs_loop, variant S | every net routed, no router DRC violation, no negative slack at WC and BC | not finished: detailed routing at 80% of its first pass; after global routing +429 ps setup (WC), +0.1 ps hold (BC) | pnr UNIT=jcs_loop VARIANT=s, pnr-sta |
| Layout of jcs_csr, jcs_fft, jcs_ddc | as jcs_loop | not started | pnr |
| Netlist from X, control outputs after reset | all known | tvalid, pready, pslverr, irq known; tuser and tlast unknown until the first packet (missed) | gate-reset |
| Netlist in the top-level testbench, mode 1 | passes | not run: flattening the netlist for Verilator stops at a net removed by synthesis (failed) | gate-top |

The synthesis figures are taken with ideal clocks and no wires. The variant D
synthesis, the coverage run and the acquisition sweep were made earlier in
this release, on older sources. doc/implementation.rst gives the figures per
unit. Units are laid out one at a time because the whole design is too large
for one flow run, and jcs_acq, jcs_pilot and jcs_eq (above 60,000 cells) are
not laid out.

## Known issues

The known-issues list is doc/known_issues.rst. In short, use case 3 misses its
lock-time target because LOCKED waits for a clean delay profile so that the
ISI-free invariant holds with long echoes, use case 4 leaves the first window
after a channel step unflagged, three clean pair runs have lost MER against
the model since the start of this release, variant D with a weak second branch
misses the use case 1 MER, stored pilots are turned wrongly when phase steps
carry an uncorrected drift, and layout, gate-level simulation and proofs of
units other than jcs_csr were not run.
