==============================
Acceptance results
==============================

.. sectnum::

Use cases
=========

The acceptance runs drive the variant S top level (tb_top) with stimulus from
the NumPy model and check the stream, the FFT output and the window record
against the model and the transmitted symbols. The testbench writes the reset
values of the loop fields into the registers, so every run uses the default
gains and lock thresholds. Each use case is a make target outside CI. It was
run from a clean export of the commit named in the table, with BUILD=build and
JOBS=3.

The table gives each target of the requirements, the figure measured and the
make target that measured it.

===== ========================================== ============================================= ============ =======
Use   Target                                     Measured                                      Make target  Commit
===== ========================================== ============================================= ============ =======
1     MER over 40 symbols after lock within      +0.30 dB (+20 ppm) and +0.18 dB (-20 ppm)     top-uc1      a158afc
      0.5 dB of the model                        from the model, pass
1     MER within 1.5 dB of the float receiver    -0.32 dB (+20 ppm) and -0.38 dB (-20 ppm)     top-uc1      a158afc
      with perfect timing and frequency          from the float receiver, pass
1     RMS timing error under 1/16 sample         2.474 (+20 ppm) and 2.449 (-20 ppm) samples,  top-uc1      a158afc
                                                 fail
3     correct mode and guard and LOCKED within   41 of 72 trials (56.9%), fail                 top-uc3      a158afc
      12 symbols in at least 95% of trials
4     40-sample step in mode 3 within one        1.942 samples at symbol 10 after the step,    top-uc4      a158afc
      sample 10 symbols after the step           fail
4     overshoot under 25%                        0.2%, pass                                    top-uc4      a158afc
===== ========================================== ============================================= ============ =======

Use case 1 runs mode 3 guard 1/8 with paths at 0 and 90 samples (0 dB and
-6 dB), 25 dB SNR, sampling offsets of +20 and -20 ppm and a carrier offset of
4.3 carrier spacings. The design measured 20.61 dB and 20.58 dB, the model
20.31 dB and 20.40 dB, and the float receiver 20.93 dB and 20.96 dB. The
timing error is taken against the loop set-point, which lies half a guard
before the strongest path, moved by the guard-centering offset r that the
design latches at the first carrier of each symbol.

Use case 3 runs six seeded trials for each of the twelve mode and guard pairs
in AWGN at 5 dB SNR, with sampling offsets of +10 and -10 ppm and carrier
offsets from -3 to +3.5 spacings. Lock time is counted from the first ADC
sample.

Use case 4 runs mode 3 guard 1/8 on a single path at 30 dB SNR and +3 ppm.
Every path moves 40 samples later at symbol 30.

Use case 1 and use case 4 were also run at commit ada357d, where the checker
took r from the window record instead of the first carrier. The stream and the
MER were the same, and the timing figures were 1.244 and 1.221 samples RMS for
use case 1 and 1.034 samples at symbol 10 with 0.1% overshoot for use case 4.
Use case 2 and the timing range runs (make top-range) were not run.

Use case 3 misses
=================

Every trial found the correct mode and guard. The table lists the trials that
missed, with the lock time in symbols. Trial 2 of mode 1 guard 1/32 reached
LOCKED after 11.37 symbols, but the scoreboard stopped the simulation because
its output MER was 2.4 dB below the model's (the trial has no MER target of its
own).

====== ====================================================================
Pair   Missed trials (lock time, symbols)
====== ====================================================================
m1g0   0 (12.78), 4 (12.51)
m1g1   0 (12.78), 4 (12.33)
m1g2   4 (12.99), 5 (12.09)
m1g3   2 (stopped), 5 (12.94)
m2g0   1 (12.94), 2 (12.79), 3 (12.45), 4 (12.56), 5 (12.23)
m2g1   2 (12.63), 4 (12.88)
m2g2   0 (12.70), 1 (12.39)
m2g3   2 (12.82), 4 (12.02)
m3g0   2 (13.94), 3 (12.45), 5 (12.37)
m3g1   0 (12.85), 1 (12.59), 2 (14.05), 3 (12.27)
m3g2   1 (12.04), 3 (12.12)
m3g3   0 (12.02), 1 (12.71), 2 (13.01)
====== ====================================================================

Causes
======

The first window came 4.0 to 5.0 symbols after the first sample in every
trial of use case 3, within the six symbols allowed to acquisition. The time
in TRACK decides the rest. The lock budget assumes an initial timing error
within the 2-sample lock threshold, and that held in 13 of 72 trials, which
locked after 9.2 to 10.0 symbols. With a larger error the two windows measured
before the first correction lands cannot count toward lock, so TRACK lasts
four windows, and five or more when the first correction (t_kp = 0.75) leaves
more than 2 samples. The initial error, inferred from the first correction,
reached 51 samples in mode 3 guard 1/4 and 151 samples in trial 2 of mode 3
guard 1/8.

In use case 1 the guard-centering offset r converges from -5.4 to -45 samples
over the 40 measured symbols. The set-point therefore moves by up to 2.4
samples per symbol, and the timing loop with the tracking gain t_kp = 0.5
follows it behind (mean error -2.09 and -2.07 samples, or -1.04 and -1.02
samples against the r of the window record). The model windows of the same
runs give 1.142 and 1.128 samples RMS against the r of each window.

In use case 4 the step is removed in three symbols. The pilot store then mixes
symbols taken before and after the step, so the delay profile shows false
paths about N/12 and N/6 from the true one, and r jumps to +20 samples in one
update. It then decays by 1/16 per symbol, and the window follows the moving
set-point one to two samples behind. The model windows of the same run give
0.913 samples at symbol 10 against the r of each window. The three symbols at the step leave the stream with an
MER near -3 dB in both the design and the model.

After the loop change
=====================

The timing loop was then changed to feed the guard-centering move forward in
full and to hold LOCKED until guard centering settles. Use cases 1 and 4 were
run again on that loop with the make targets named in the table. Use case 3
was not run again in full.

===== ========================================== ============================================= ===================
Use   Target                                     Measured                                      Make target
===== ========================================== ============================================= ===================
1     MER within 0.5 dB of the model             20.81 dB against 20.79 dB (+20 ppm) and       run-top_uc1_pos,
                                                 20.81 dB against 20.86 dB (-20 ppm), pass     run-top_uc1_neg
1     MER within 1.5 dB of the float receiver    -0.10 dB and -0.15 dB, pass                   run-top_uc1_pos,
                                                                                               run-top_uc1_neg
1     RMS timing error under 1/16 sample         0.268 (+20 ppm) and 1.286 (-20 ppm) samples,  run-top_uc1_pos,
                                                 fail                                          run-top_uc1_neg
4     within one sample 10 symbols after the     1.010 samples, fail                           run-top_uc4
      step
===== ========================================== ============================================= ===================
