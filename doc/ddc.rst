==============================
Down-converter (jcs_ddc)
==============================

.. sectnum::

Design
======

One jcs_ddc serves each antenna branch. It takes the real 12-bit IF samples
of its ADC at 8 Fs, one strobe every six cycles, and mixes them to baseband
with a 32-bit NCO. Two decimating FIR filters bring the complex signal from
8 Fs to 4 Fs and from 4 Fs to 2 Fs, and a cubic Farrow interpolator resamples
it onto the corrected Fs timeline. The carrier loop steers the NCO, and the
timing loop steers the interpolator through a rate word and phase steps. An
activity monitor watches the ADC strobe cadence and reports a lost branch.

The data path is time-shared. One table and one multiplier serve the mixer,
each decimator has one multiplier for I and one for Q, and the interpolator
has one multiplier for both. No pipeline stage holds more than one multiplier
or more than one adder of 32 bits or more.

.. code-block:: text

    adc_data --> NCO + mixer --> FIR 1 (8 Fs to 4 Fs) --> FIR 2 (4 Fs to 2 Fs) --> Farrow --> fs
      |           ^  cfg.if_word, ctl.nco_corr                                 ^  ctl.rate, ctl.step
      +--> activity monitor --> fs.active, fs.lost

The table lists the ports.

=============== ============== =====================================================
Port            Direction      Use
=============== ============== =====================================================
clk             in             48 Fs clock
rst_n           in             synchronous reset, active low
adc_data        in             12-bit two's complement IF sample
adc_valid       in             sample strobe, nominally every 6 cycles
cfg             jcs_cfg_if     if_word, branch_en[BRANCH], loss_strobes, land, restart
ctl             jcs_ctl_if     nco_corr, rate
sync            jcs_sync_if    boundary, collecting, step_applied
fs              jcs_fs_if      valid, i, q, active, lost (all registered)
=============== ============== =====================================================

The parameter BRANCH selects the bit of cfg.branch_en that enables the unit.

Data path formats
=================

The table gives the rate and format at each point. Sample rates assume a
regular ADC strobe.

===================== ===================================== ==========================
Point                 Rate                                  Format
===================== ===================================== ==========================
ADC input             8 Fs, strobe every 6 cycles           12-bit signed, real
Mixer output          8 Fs                                  16-bit signed I and Q
First decimator       4 Fs, every 12 cycles                 16-bit signed I and Q
Second decimator      2 Fs, every 24 cycles                 16-bit signed I and Q
fs output             Fs, strobes 48 cycles apart, 24 or 72 16-bit signed I and Q
                      at a repeat or skip
===================== ===================================== ==========================

NCO and mixer
=============

The phase accumulator holds 32 bits and advances once per accepted ADC sample.
Sample a (counted from 0 after reset or soft restart) is mixed with phase

.. math::

   \phi_0 = 0, \qquad \phi_{a+1} = (\phi_a + W_a) \; \mathrm{mod} \; 2^{32}

where :math:`W_a` is the word in force when sample a is on the pins. One LSB of W is
8 Fs / 2^32 = 0.015138 Hz, and one mode 3 carrier spacing is 2^16 LSB. The
mixer multiplies by exp(-j 2 pi phi / 2^32), so a positive word moves +IF to
DC.

The word is W = nominal + ctl.nco_corr (modulo 2^32). The nominal word is
taken from cfg.cfg.if_word in every cycle in which cfg.land is asserted, and
its reset value is 0x3000_0000 (1.5 Fs). W is recomputed in the cycle after
each sync.boundary, because jcs_loop registers its new correction at the
boundary, and in every cycle in which sync.collecting is low, from the nominal
word (the landing value in the cycle of a landing) and ctl.nco_corr of that
cycle. The NCO registers these inputs first, so a word computed from the
inputs of cycle t applies to every ADC strobe on the pins in cycle t + 1 or
later. The phase is cleared only by rst_n and cfg.restart, so every
change of frequency is phase continuous.

The sine table holds one quarter wave of 1024 entries,
T(i) = round(32767 sin(2 pi (i + 0.5) / 4096)), mirrored to a full wave S(p)
of 4096 entries. With p = phi[31:20], the mixer computes

.. math::

   I = \lfloor (x \cdot S(p + 1024) + 2^{10}) / 2^{11} \rfloor, \qquad
   Q = \lfloor (x \cdot S(p + 2048) + 2^{10}) / 2^{11} \rfloor

with the table address taken modulo 4096. The largest product, 2048 x 32767,
still fits 16 bits after rounding, so the mixer never saturates. The half-LSB
table offset cancels the mean of the address truncation, and the phase
truncation spurs lie near -72 dBc.

The mixer image sits at -2 IF. The supported IF range is 1.18 Fs to 2.82 Fs
(9.59 MHz to 22.92 MHz, words 0x25C2_8F5C to 0x5A3D_70A4), where the image
band (-2 IF +/- 2.79 MHz) falls inside the stopband of the first decimator.

Decimators
==========

Both decimators are odd-length symmetric FIR filters with 18-bit coefficients
scaled by 2^18, designed by Parks-McClellan and generated with
rtl/ddc/jcs_ddc_coef_gen.py into rtl/ddc/jcs_ddc_coef_pkg.sv. The table gives
the masks, which ddc_mask checks on the coefficients that are built.

================= ====== ============ ================ =========================== ==============
Filter            Taps   Input rate   Passband         Stopband                    Attenuation
================= ====== ============ ================ =========================== ==============
First decimator   17     8 Fs         0 to 2.79 MHz,   2 Fs to 4 Fs                75 dB minimum
                                      +/-0.05 dB
Second decimator  45     4 Fs         0 to 2.79 MHz,   5.34 MHz to 2 Fs            70 dB minimum
                                      +/-0.05 dB
Cascade           \-     8 Fs         +/-0.1 dB        every input frequency that  70 dB minimum
                                                       lands in 0 to 2.79 MHz or
                                                       in 5.34 MHz to Fs at 2 Fs
================= ====== ============ ================ =========================== ==============

Each filter computes, for every odd input index n with n >= taps - 1,

.. math::

   y = \mathrm{sat}_{16}\left(\left\lfloor \left(2^{17} + \sum_k h_k x_{n-k}\right)
       / 2^{18} \right\rfloor\right)

so the first decimator output follows mixer samples 17, 19, 21 and so on, and
the second decimator output follows first-decimator samples 45, 47, 49 and so
on. The pair sharing a coefficient is added before the multiply, which takes
(taps + 1) / 2 multiplies per output and lane: 9 of the 12 cycles available in
the first filter and 23 of 24 in the second. The delay line holds taps + 2
samples so that two new samples can arrive during a tap sequence.

Farrow interpolator
===================

The interpolator runs on the 2 Fs samples :math:`x_j` of the second decimator, with
j counted from 0 after reset or soft restart. Output sample k is taken at
position :math:`P_k` (in 2 Fs samples), held as an integer base :math:`n_k` and a
31-bit fraction :math:`f_k`. The first output sits at :math:`P_0 = 1`
(n = 1, f = 0). Every output
advances the position by

.. math::

   P_{k+1} - P_k = 2 + \mathrm{rate} \cdot 2^{-31} + s_k \cdot 2^{-11}

where rate is the signed 24-bit ctl.rate and :math:`s_k` is the slice of the pending
phase step taken at output k. A positive rate makes the interpolator consume
input faster, and one rate LSB is 2^-32 of the nominal step (2.33e-4 ppm), so
the range is +/-1953 ppm. The 20 ppm and 50 ppm rates are words 85899 and
214748.

A phase step of p (sync.step_applied, 1/4096 Fs sample) is added to a pending
sum at each sync.boundary. It is the step that jcs_acq has put into A(n) for the
next window, so a command that reaches jcs_loop's port in the cycle of the
boundary can never move the samples without moving A(n). The sum saturates at
three Fs samples (+/-12288), which only a branch without strobes reaches.
Each output takes from the pending sum a slice :math:`s_k` clipped to +/-1024, that is a quarter of an Fs
sample, so a step of up to +/-4096 completes within four outputs and the base
index never advances by less than one or more than three input samples. A
positive step moves the sampling instants later.

The rate is taken from ctl.rate in the cycle after each sync.boundary and in
every cycle in which sync.collecting is low, and it is cleared only by rst_n. The rate
and the pending step that produce :math:`P_{k+1}` are those held when output k is
triggered, 12 cycles before its fs strobe. A boundary in cycle t therefore acts
first on the increment after the earliest output whose fs strobe comes in cycle
t + 14 or later.

When the fraction carries or borrows, the base advances by three or by one
input sample instead of two. The next fs strobe then comes after 72 cycles
(skip) or 24 cycles (repeat) instead of 48. This happens whenever the
accumulated phase crosses a whole 2 Fs sample, that is half an Fs sample, and
output k is triggered by the arrival of :math:`x_{n_k + 2}`.

The output uses the Catmull-Rom cubic (Keys, a = -1/2) in Farrow form with
:math:`\mu = \lfloor f / 2^{15} \rfloor` (16 bits) and :math:`x_{-1}, x_0, x_1, x_2`
the samples at n - 1 to n + 2. The coefficients are doubled so that only shifts and adds form
them, and every value below is an integer:

.. math::

   c_1 &= x_1 - x_{-1} \\
   c_2 &= \mathrm{sat}_{18}(2 x_{-1} - 5 x_0 + 4 x_1 - x_2) \\
   c_3 &= \mathrm{sat}_{18}(3 (x_0 - x_1) + x_2 - x_{-1}) \\
   s_2 &= \mathrm{sat}_{18}(\lfloor (2^{16} c_2 + 2^{15} + c_3 \mu) / 2^{16} \rfloor) \\
   s_1 &= \mathrm{sat}_{18}(\lfloor (2^{16} c_1 + 2^{15} + s_2 \mu) / 2^{16} \rfloor) \\
   y   &= \mathrm{sat}_{16}(\lfloor (2^{17} x_0 + 2^{16} + s_1 \mu) / 2^{17} \rfloor)

At :math:`\mu = 0` the output equals :math:`x_0`. The worst-case droop at 2.79 MHz over all
positions is 0.25 dB (at :math:`\mu = 1/2`).

Saturation, rounding and scaling
================================

Every rounding adds half an LSB and shifts right (round half up). The mixer
output cannot overflow. The decimator outputs saturate to 16 bits, which an
in-band signal cannot reach (a full-scale ADC tone gives 16376) but strong
out-of-band content can. The interpolator saturates :math:`c_2, c_3, s_2` and :math:`s_1` to 18
bits and its output to 16 bits.

A real IF tone of amplitude A ADC LSB at IF + f gives an fs tone of complex
amplitude

.. math::

   |y| = 8 A \, |H_1(f)| \, |H_2(f)| \cdot 32767 / 32768

where :math:`H_1` and :math:`H_2` are the responses of the two decimators, so one ADC LSB of
tone amplitude becomes 8 LSB at the output in the passband.

Latency
=======

The position P of an fs sample corresponds to ADC sample :math:`4 P + 55`, counted from
the first ADC sample accepted after reset or soft restart, so output k = 0 with
rate and step at zero represents ADC sample 59. The ADC strobe that completes
output k is sample :math:`4 n_k + 115`, and its fs strobe follows that ADC strobe on
the pins by 64 cycles. From the ADC strobe of the instant a sample represents
to its fs strobe, the latency is :math:`6 (60 - 4 \mu) + 64 = 424 - 24 \mu`
cycles, or 8.83 Fs samples at :math:`\mu = 0`. The first fs sample after reset or soft restart is
completed by ADC sample 119.

Branch activity monitor
=======================

The monitor judges the branch against its own cadence of six cycles. A strobe
that comes less than six cycles after the last accepted one is dropped by the
data path. The table lists the rules. Counting starts with the first strobe
after reset, soft restart or enable.

======================= ==================================================================
Event                   Rule
======================= ==================================================================
strobe on cadence       exactly six cycles after the previous strobe or expected slot,
                        sets fs.active and clears the miss count
missed strobe           a slot six cycles after the previous strobe or slot passes
                        without one, clears fs.active and counts one miss
strobe off cadence      any other strobe, clears fs.active and the miss count
branch lost             the consecutive miss count reaches cfg.loss_strobes (0 acts as
                        1), one-cycle pulse on fs.lost
lost state              no fs samples and fs.active low, until the branch is disabled
                        (cfg.branch_en[BRANCH] low), a soft restart or reset
branch disabled         no fs samples, monitor cleared, data path keeps running
======================= ==================================================================

From the first accepted strobe after reset or soft restart on, the data path
accepts one sample in every slot of six cycles. A slot without a strobe takes
a fill, which repeats the last ADC sample, so the NCO, the decimation phase and
the Farrow position advance exactly as on a branch whose strobes keep coming.
A late strobe is replaced by the fill of its slot and then dropped. A disabled
or lost branch therefore keeps its data path on the same corrected timeline as
the other branch, and a branch that is enabled again delivers time-aligned
samples once its filters hold new samples.

Reset and soft restart
======================

rst_n clears every control register, including the nominal and active NCO
words (0x3000_0000) and the rate (0). While rst_n is low, ADC strobes are
ignored and fs.valid, fs.active and fs.lost are low. A strobe in the first
cycle after rst_n rises is accepted as sample 0.

cfg.restart clears the NCO phase, the pending phase step, the interpolator
position and every pipeline stage, and it keeps the NCO words and the rate.
Samples in flight are discarded, and the fs strobe in the cycle after the
restart is suppressed. A strobe in the cycle of the restart pulse is the first
sample of the new run. The decimators and the interpolator deliver nothing
until their delay lines hold samples of the new run only.

Verification
============

The unit testbench dv/unit/ddc/tb_ddc.sv drives the ADC, configuration and
loop interfaces and logs every strobe and event. A Python model written from
this specification (dv/unit/ddc/ddc_model.py) recomputes every NCO phase, every
fs sample bit for bit, its strobe cycle, and the fs.active and fs.lost
transitions from the log's inputs. Checker dv/checkers/jcs_ddc_chk.sv is bound
to the unit in every run. The table gives the tests and the results measured
by make run-<test>.

============ ========================================================= ===========================================
Test         Stimulus                                                  Measured
============ ========================================================= ===========================================
ddc_mask     coefficients of rtl/ddc/jcs_ddc_coef_pkg.sv               passband 0.020 / 0.034 / 0.054 dB,
                                                                       stopband 81.5 / 76.7 dB, cascade 78.0 dB,
                                                                       image 81.5 dB or more, droop 0.254 dB
ddc_tone     tones at IF + 0.7, IF - 2.1 and IF + 6.5 MHz, 14000       amplitude error -0.001 dB, phase error
             samples at the full strobe rate                           0.0008 rad, residual -72.8 dB,
                                                                       all strobes 48 cycles apart
ddc_nco      corrections and retunes without windows, at boundaries,   phases and samples bit exact, 61
             and between boundaries, soft restart                      distinct increments
ddc_farrow   rates 0, +/-20 ppm and +/-50 ppm, steps from 1 to 4096    26 skips, 30 repeats, crossings by rate
             of both signs, restarts                                   alone at all four rates, bit exact
ddc_reset    reset and soft restart in mid-traffic with a strobe and   bit exact, no strobe during reset
             a boundary in the first cycle after each
ddc_monitor  one and two missed strobes, early and late strobes,       active and lost transitions exact,
             loss, disable and enable, limit 0, strobes stopping       3 loss pulses
============ ========================================================= ===========================================

ddc_nco lands IF retunes while ctl.nco_corr is not zero and compares every NCO
phase, so it shows that a retune keeps the phase and adds the loop's correction
to the new word. The Farrow rate and the phase step are also exercised in closed
loop with jcs_loop by the drift tests of doc/loop.rst (make run-drift_m1_pos,
run-drift_m1_neg, run-drift_m3_pos and run-drift_m3_neg), which find the rate
equal to the sampling offset within 0.3% at +20 and -20 ppm and no difference
between skips and repeats.
