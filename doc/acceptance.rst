==============================
Acceptance results
==============================

.. sectnum::

Acceptance runs
===============

The acceptance runs drive the variant S top level (tb_top) with stimulus from
the NumPy model and check the stream, the window starts and the lock time
against the model and the generator's truth. The testbench writes the loop
fields with the reset values of the loop datasheet, so every run uses the
default gains and lock thresholds, and it loads a different invented seed set
for each of the three modes. Every run is one simulator process with a fixed
seed. make test starts all of them as parallel jobs together with the unit
tests, and each use case can also be run alone (make top-uc1, top-uc3 and
top-uc4).

The table lists the runs.

============== ================================================================ =================
Test           Stimulus                                                         Symbols
============== ================================================================ =================
top_uc1_pos    mode 3 guard 1/8, paths at 0 and 90 samples (0 and -6 dB),       66
               25 dB SNR, +20 ppm, carrier offset 4.3 spacings
top_uc1_neg    as top_uc1_pos at -20 ppm                                        66
top_uc3        72 trials, six per mode and guard pair, AWGN at 5 dB SNR,        18 per trial
               +10 or -10 ppm, carrier offsets from -3 to +3.5 spacings
top_uc4        mode 3 guard 1/8, one path, 30 dB SNR, +3 ppm, every path        46
               40 samples later from transmitted symbol 30
============== ================================================================ =================

Timing measurement
==================

The timing error of a window is its start minus the loop set-point, which
lies half a guard before the useful part of the strongest path, moved by the
guard-centering offset r in force for that window. The testbench monitor
(dv/tb/jcs_timing_mon.sv) records, for the first sample of every window, the
Farrow position of that sample. The position P, counted in 2 Fs samples from
the start of the run, stands for ADC sample 4 P + 55 of the run, as the
down-converter datasheet states, and the monitor adds the place of the run's
first sample in the ADC file. The generator's truth gives the useful-part
start of the strongest path of every transmitted symbol in the same ADC
samples. r is ctl.r at the window's first sample.

The instant rule is checked on every run of use case 1. The first 20,000
Farrow outputs are recorded with their instants, and the model's
down-converter output is interpolated at those instants. The best alignment
is found within 0.0001 samples of zero, with a residual 54.6 dB below the
signal (61 dB on a noiseless mode 1 run). The model's own windows, measured in
the same way on the same files, give 0.010 to 0.016 samples RMS in use case
1, so the measurement resolves far below 1/16 sample.

The earlier reading, from the phase slope of the FFT output against the
transmitted carriers, is still printed as a second reading. It is not checked,
because it reads 0.225 samples RMS on model windows whose true error is 0.013
samples.

Use case 4 is measured against the centre of the ISI-free region of the
truth, which for one path is the set-point with r = 0. A window is taken as
jumped when its start moves more than 8 samples against the symbol period,
and the channel jumps at the step. Every symbol whose pilot store spans a
jump (the jumped symbol and the three after it) must carry the
discontinuity flag.

Results
=======

The runs were made on commit 98862a1 with BUILD=/work/bld/vsync. The table
gives each target of the requirements, the figure measured and the make
target that measured it.

===== ========================================== ============================================= ================
Use   Target                                     Measured                                      Make target
===== ========================================== ============================================= ================
1     RMS timing error under 1/16 sample over    0.0811 samples at +20 ppm, fail, and 0.0101   run-top_uc1_pos,
      40 symbols after lock                      samples at -20 ppm, pass                      run-top_uc1_neg
1     MER within 0.5 dB of the model             20.83 dB against 20.83 dB (+20 ppm) and       run-top_uc1_pos,
                                                 20.81 dB against 20.85 dB (-20 ppm), pass     run-top_uc1_neg
1     MER within 1.5 dB of the float receiver    -0.14 dB (+20 ppm) and -0.13 dB (-20 ppm),    run-top_uc1_pos,
      with perfect timing and frequency          pass                                          run-top_uc1_neg
3     correct mode and guard and LOCKED within   66 of 72 trials (91.7%), fail                run-top_uc3
      12 symbols in at least 95% of trials
4     within one sample 10 symbols after a       5.76 samples from the ISI-free centre, fail   run-top_uc4
      40-sample step
4     overshoot under 25%                        0%, pass                                      run-top_uc4
4     every symbol whose window or channel       transmitted symbols 30 and 31 unflagged,      run-top_uc4
      jumped leaves flagged                      fail
===== ========================================== ============================================= ================

At +20 ppm the block locked at transmitted symbol 11 with an error of -0.240
samples, which the Farrow rate estimate removed over the next 20 symbols
(-0.114 at symbol 14, -0.032 at symbol 21, under 0.01 from symbol 31 on). The
guard-centering offset r was still near zero at lock, so the window sat 31.7
samples RMS from the centre of the ISI-free region over the 40 symbols. At
-20 ppm the block locked at symbol 20, after guard centering had settled,
0.67 samples RMS from the centre.

In use case 4 the step was removed from the loop's point of view within three
symbols, but r had reached +21.3 samples at the first window after the
pull-in shifts of TRACK, although the channel has one path, and it decayed by
1/16 per symbol. It was still 6.1 samples when the step came, so the window
settled towards a set-point 5 to 6 samples from the centre. The symbols taken
after the channel step and before the window moved left without the flag,
and the four after the window moved were flagged. Design and model both put
out the three symbols at the step near 0 dB, which brings the run MER to 8 dB
in both.

Use case 3 misses
=================

Every trial found the correct mode and guard. The table lists the six trials
that locked later than 12 symbols after the first sample, with the state of
every window as the monitor recorded it. These figures come from trial files
of 18 symbols. The trials now hold 14 symbols, which is enough for a lock
within 12, so a later lock is reported as no lock.

========= ========== ============================================================
Trial     Lock       State per window
========= ========== ============================================================
m1g2_0    15.40      FREQ x8, TRACK x3, LOCKED
m1g2_5    12.09      FREQ x3, TRACK x5, LOCKED
m1g3_0    14.68      FREQ x6, TRACK x4, LOCKED
m1g3_5    14.94      FREQ x6, TRACK x4, LOCKED
m2g2_1    12.39      FREQ x4, TRACK x5, LOCKED
m2g3_4    12.02      FREQ x3, TRACK x5, LOCKED
========= ========== ============================================================

In four misses the block stayed in FREQ for four to eight windows, and in
the other two TRACK took five windows. The FREQ windows were not traced
further. The integer carrier-offset search misses its 9/8 margin in 3 of 14
searches at 5 dB in the pilot unit tests and is then repeated, which would
explain them.

Run time
========

The runs use one CPU each. The table gives the CPU time measured with three
jobs in parallel on the shared machine.

==================== ============== ==================
Run                  Each           Total
==================== ============== ==================
top_uc1_pos, _neg    about 400 s    800 s
top_uc3 trials       25 to 129 s    4,457 s (72 trials)
top_uc4              282 s          282 s
==================== ============== ==================

The acceptance runs therefore need about 5,500 CPU seconds, or about 12
minutes on eight cores if nothing else ran, and the longest single run is
about 7 minutes. The whole make test was not timed on eight cores, because
the machine is shared.
