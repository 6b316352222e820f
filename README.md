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
  carrier offset, with the correlation and energy sums of both branches added
  in variant D (both branches' samples in one macro word) and the branch of
  larger correlation energy reported; the window generator and symbol
  descriptors (jcs_acq).
- Memory-based radix-2 FFT for 2K, 4K and 8K with one butterfly per cycle,
  block floating point and rotating buffers shared by both branches, plus the
  2048-point inverse transform of the delay profile (jcs_fft).
- Scattered- and continual-pilot extraction from firmware tables with a seed
  set per mode, 18-bit CORDIC, timing error from the pilot phase slope with
  least-squares weights, integer carrier-offset search summed over symbols
  with a margin, pattern-phase detection, rotation by the window's intended
  offset, the window drift left to phase steps, branch weights from pilot
  coherence and the delay-profile scanner over one period of a profile of
  one symbol or of the whole store (jcs_pilot).
- Synchronization state machine with a time-out and a reacquisition exit in
  every acquisition state, type 2 timing controller with proportional,
  differential and Smith-predictor terms, PI carrier loop, two gain sets with
  bumpless switching, lock detectors, guard centering from one-symbol delay
  profiles in the first windows of TRACK and from the whole store after, with
  the side of ambiguous paths taken from the guard correlation, and the
  primary branch from the correlation energy and then pilot coherence
  (jcs_loop).
- Pilot store turned by the window movement since each entry, time and
  frequency interpolation, one-tap equalizer by reciprocal, noise power of
  each branch measured on its own pilots, maximal-ratio combining of the
  coherent branches weighted by that noise in variant D, CSI as the combined
  SNR with a committed scale, output held until every branch in use has a
  full store and a measured noise power, and a one-symbol output buffer with
  whole-symbol drops (jcs_eq).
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

CI must finish within 75 minutes on two cores with JOBS=2. The simulators
are built for that: every build compiles Verilator's run-time library at -O2
and through ccache (installed by .ci/run), so the library is compiled once
for all 16 simulators and the mutant copies. The two top-level simulators
are built with Verilator's -O3 and link-time optimization, which inlines the
library's assertion-control and scheduler calls. Their build takes 299
CPU-seconds for both, against 392 before, and a top-level run takes 15% to
22% less CPU than before (uc3_m1g0_0 11.5 against 14.1 CPU-seconds,
uc3_m3g0_0 64 against 83, d_mrc 41 against 49, each pair run at the same
time) with the same window, timing and stream dumps byte for byte.
top_uc1_pos prints the same figures as before (20.85 dB, RMS timing error
0.0096 samples). make test starts its
longest runs first. make formal runs its proofs JOBS at a time. make
mutants builds each mutant's unit at -O1, and takes the unmutated results
from make test when no tracked file changed after them.

The CPU time of each part is listed below. The machine was shared, at a load
of 20 to 45, while they were measured. Repeated runs of one binary varied by
up to 35%, so each speed-up was measured on runs made at the same time.

| Part | CPU-minutes | Source |
| --- | --- | --- |
| make lint elab | 0.4 | measured on this tree |
| 16 simulator builds | 11 (was 16.5) | each build measured on this tree, the units with the cached library estimated |
| make test, unit tests | 12 | eight-core run of cb812f1 |
| make test, 72 use case 3 trials | 59 (was 69) | eight-core run of cb812f1, simulator part scaled by 0.83, less the model, which the trials no longer run (0.8 to 1.2 CPU-seconds per trial on this tree) |
| make test, use cases 1, 2, 4 and the variant D combining runs | 37 (was 43) | the same |
| make test, other top-level runs | 38 (was 46) | the same, with top_dr2 and top_d_drop_b1 scaled by their short and full runs on this tree (47 against 63 and 57 against 78 CPU-seconds) |
| make formal | 3.5 | make formal JOBS=2 on this tree |
| make mutants | about 20 (was 52) | the 14 mutants of jcs_ddc, jcs_csr and jcs_eq run on this tree (6.4), the rest estimated from their tests, with M33 killed by the first test of jcs_acq |

The sum is about 181 CPU-minutes, so .ci/run on two cores is estimated at
about 90 minutes. The longest single runs (top_d_uc1_pos 9 CPU-minutes, the
csr_tables proof 3) start early or beside other work. The estimate misses the
limit by about 15 minutes. The use-case figures, the unit tests, the builds,
lint, elaboration and the proofs take about 123 CPU-minutes, so CI fits only
if the other top-level runs and make mutants together take about 22
CPU-minutes instead of 58. Most of the other top-level runs need their whole
file: the model locks near the end of the mode 3 pair files and of the skip
and repeat files, top_range_pos measures ten symbols after a step at symbol
26, top_reset_ports fits three acquisitions, and top_refuse has no count of
its six refusals that would catch a run ended before them. make coverage is
left out of CI because it builds every simulator again with coverage
counters, and its unit phase alone took 20 CPU-minutes. On eight cores,
.ci/run on a clean clone of cb812f1 with an empty HOME took 36 minutes and
181 CPU-minutes up to the end of make test (measured). No two-core run was
made on this tree, because the load of the machine never fell below 20.

## Measured results

The table gives the figures measured on this tree or on the commit named in
doc/acceptance.rst, each with the make target that measured it. A figure that
was measured before the last change of the units it depends on says so.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Use case 1, variant S, RMS timing error (+20 / -20 ppm) | under 1/16 sample | 0.0096 / 0.0074 samples | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, variant S, MER against the model / the perfect receiver (+20 / -20 ppm) | within 0.5 dB / 1.5 dB | 20.85 / 20.87 dB against the model's 20.85 / 20.85 dB and the perfect receiver's 20.96 / 20.94 dB | run-top_uc1_pos, run-top_uc1_neg |
| Use case 1, variant D, +20 ppm | as variant S | 25.14 dB against the model's 25.04 and the ideal maximal-ratio receiver's 25.32 dB, RMS 0.0084 samples; CSI spread 1.37 dB against 1 dB (missed) | run-top_d_uc1_pos |
| Use case 1, variant D, branch B 20 dB below A / behind its own gain control | as variant S | 20.11 / 20.20 dB against the ideal receiver's 21.05 dB, RMS timing error 0.0871 / 0.0867 samples (missed), before the lock changes | run-top_d_uc1_low, run-top_d_uc1_agc |
| Use case 1, variant D, one branch at noise only | as variant S | branch 1: 21.82 dB, model 21.78, ideal 21.84, RMS 0.0089 samples; branch 0: 20.39 dB, model 20.38, ideal 20.43 | run-top_d_quiet_b1, run-top_d_quiet_b0 |
| Use case 2, reconfiguration under random backpressure (S / D) | each change at the next boundary and flagged | 12 / 14 landings at their boundaries with the first symbol flagged, NCO word and phase checked at every sample | run-top_uc2, run-top_d_uc2 |
| Use case 2, guard change by the broadcaster | reacquired within 16 symbols | 14.1 symbols, 21.75 dB after the change against the perfect receiver's 21.79 dB | run-top_uc2_guard |
| Use case 3, LOCKED with the right mode and guard within 12 symbols at 5 dB | 95% of 72 trials | 71 of 72 (98.6%), right pair in all, LOCKED after 7.22 to 11.55 symbols (median 9.57); m1g1_1 after 14.37 | run-top_uc3 |
| Use case 4, 40-sample step in mode 3 | within 1 sample in 10 symbols, overshoot under 25% | pass, with the flag rule of doc/stream.rst | run-top_uc4 |
| Weak echo, -10 dB at 90% of guard 1/32, mode 1, 5 dB | no locked window outside the ISI-free region | none outside | run-top_echo_m1g32_weak |
| Clean channel MER, modes 1 / 2 / 3 | model margin 1 dB | 54.81 / 51.99 / 54.57 dB against the model's 43.15 / 50.03 / 46.33 dB | run-top_clean_m1, _m2, _m3 |
| Farrow skip and repeat aimed at a pending commit, variant S | landing at its own boundary, flagged, shift right | pass, window moves within 0.014 samples of the truth | run-top_cross_s_skip, run-top_cross_s_repeat |
| Variant D acquisition, 12 pairs at 5 dB / one branch at noise only | LOCKED within 12 symbols | 8 of 12 / 0 of 12, right pair in all (missed) | run-top_d_acq, run-top_d_acq_quiet |
| jcs_acq, variant D with one branch at noise only, 72 trials | right pair | 71 of 72 within 6 symbols | acq-sweep-d |
| FFT work per symbol, variant D, mode 1 guard 1/32 | every result before the next window ends (plan estimate 40%) | 40.7%, every result in time | run-fft_d_b2b |
| Proofs | closed | eight proofs, all unbounded, 6.6 minutes on eight cores on 5f732f8; the whole jcs_fft accounting did not close and is not in make formal | formal |
| Line / branch coverage, lowest unit (unit tests only) | 90% | 93.8% (jcs_loop) / 92.6% (jcs_eq); top-level phase and 22 of 68 cover points not measured | coverage |
| Mutants | every row killed or proved equal | 27 killed, 3 proved equal, none waived, 8 minutes on eight cores on b1edcf4 | mutants |
| Variant S synthesis: cells, area, macros, setup slack | 0 ps or more at 2563 ps | 378,587 cells, 144,167 um2, 28 macros, +621.5 ps on e705e99 | synth VARIANT=s |
| Variant D synthesis | as variant S | 421,567 cells, 37 macros, +826 ps, on older sources | synth |
| Layout, one unit at a time from one config.mk and one SDC | every net routed, no DRC violation, no negative slack at WC and BC | none finished; jcs_loop (8b42f6d) still in detailed routing at 22:07 UTC (iteration 2, 391 violations open, 596 after iteration 1), +399.6 ps setup (WC) and -0.2 ps hold (BC) after global routing; jcs_csr, jcs_fft and jcs_ddc not started (one layout at a time); jcs_acq, jcs_pilot and jcs_eq too large for the machine | pnr UNIT=jcs_loop VARIANT=s, pnr-sta |
| Netlist from X in Icarus, control outputs after reset | all known | all six known in every one of 2,104 cycles, netlist of e705e99 | gate-reset |
| Netlist in the top-level testbench | passes | no verdict (failed): flattening passes on e705e99, the C++ compile of the simulator had finished none of its eight units at 22:00 UTC | gate-top |

The synthesis figures are taken with ideal clocks and no wires.
doc/implementation.rst gives the figures per unit, and doc/acceptance.rst the
use-case runs in detail.

## Known issues

The known-issues list is doc/known_issues.rst. This tree is not release 1.0.
A release needs every unit laid out with no negative slack, the netlist
through the top-level test, guard centering from both branches of variant D
and a CI run shown within its limit on two cores, and none of these is done.
In short:

- Variant D acquisition with one branch at noise only locks late or not at
  all, and four of the twelve variant D acquisition trials lock after 12
  symbols.
- Guard centering of variant D uses the primary branch's delay profile alone,
  so a strong echo on the other branch can leave the shared window outside
  that branch's ISI-free region (top_d_dr18).
- Variant D with a branch 20 dB below the other misses the use case 1 timing
  error, and the CSI of three variant D runs leaves the model by more than
  1 dB RMS since LOCKED comes earlier.
- No unit layout finished, the netlist has not passed the top-level test,
  and make coverage did not run to its end on this tree.
- CI is not shown to finish within 75 minutes on two cores.
