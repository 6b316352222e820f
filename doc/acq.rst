=============================================
Acquisition and window generator (jcs_acq)
=============================================

.. sectnum::

Design
======

jcs_acq finds mode, guard, symbol position and fractional carrier offset from
the guard-interval autocorrelation of the received signal, and then cuts the
corrected Fs timeline into FFT windows. A single-port delay memory holds the
most recent 10,240 samples of every branch, both branches of variant D in one
word. For every sample the correlator forms the lag products at 2048, 4096 and
8192 and updates twelve running sums, one per mode and guard pair, over the
branches together. A normalization pipeline turns each
sum into a metric and an angle, twelve peak trackers follow the metric over
their own symbol periods, and a confirmation stage picks the pair whose peaks
repeat at a consistent position. The window generator then produces windows of
N samples separated by gaps, with one descriptor per window, and applies the
loop's integer window shifts at each boundary.

.. code-block:: text

    fs[b] --> word of all -----> delay memory + running sums --> metric (CORDIC, divider)
              branches          
                  |                 (jcs_acq_corr)                 (jcs_acq_metric)
                  |                                                      |
                  |                      peak trackers, threshold, confirmation (jcs_acq_peak)
                  |                                                      |
                  +------------------> window generator (jcs_acq_win) <--+-- acq.confirmed
                                         |  win, sync, descriptors           acq.change
                                         ^  ctl.shift, ctl.step

The table lists the sub-modules.

================= ==========================================================
Module            Contents
================= ==========================================================
jcs_acq           branch inputs, timeline counter, state machine, status
jcs_acq_corr      delay memory sequencer, products, running sums
jcs_acq_metric    normalization, CORDIC, gain removal, divider
jcs_acq_cordic    vectoring CORDIC, 16 iterations, two per stage
jcs_acq_peak      peak trackers, threshold, consistency, averaging
jcs_acq_win       windows, gaps, shifts, A(n), boundaries, descriptors
================= ==========================================================

The table lists the ports. Every output leaves a register.

=========== ============== ============================================================
Port        Type           Use
=========== ============== ============================================================
clk         in             48 Fs clock
rst_n       in             synchronous reset, active low
fs[b]       jcs_fs_if      valid, i, q, active, lost of each branch (registered on entry)
cfg         jcs_cfg_if     enable, branch_en, acq, generation, bank, land, restart
ctl         jcs_ctl_if     cmd_valid, shift, step, timing_jump, branch_good,
                           nco_corr
acq         jcs_acq_if     confirmed, change, dropout, mode, guard, frac_word,
                           metric, peak_branch, pulse_valid, pulse_lead,
                           pulse_trail; reacquire in
sync        jcs_sync_if    running, collecting, boundary, symbol, mode, guard,
                           shift_applied, step_applied, acc
win         jcs_win_if     window samples of every branch in use, desc, abort
stat        jcs_stat_if    mode, guard, pair_valid, window_offset, branch_active,
                           ev_branch_lost, ev_pair_change, ev_window,
                           ev_window_cut
=========== ============== ============================================================

The parameter BRANCHES is 1 in variant S and 2 in variant D. In the equations
mode is the enum value (0, 1, 2 for 2K, 4K, 8K), while the test descriptions
name the standard's modes 1 to 3.

Branches and timeline
=====================

A branch is a candidate when its cfg.branch_en bit and fs[b].active are set
and it has not been declared lost. A candidate is in use at once when no
branch is in use, as after a reset or a soft restart. A candidate that joins
while another branch is in use waits until it has delivered 32 fs samples as
a candidate, which is longer than the filter span of its down-converter, so
no sample taken from before its strobes returned reaches a window. A branch
in use stays in use while it is a candidate.

Every branch in use is correlated, except a branch whose ctl.branch_good bit
is clear while another branch in use has its bit set. jcs_loop clears the bit
when a branch's pilot coherence falls below cfg.coh_threshold, so a faded
branch whose ADC still strobes stops diluting the correlation energy once a
coherence record exists. Before that record every branch is marked good and
every branch in use is correlated, so the unit acquires on whichever branch
carries the signal. No branch is chosen by its activity, and the unit itself
never needs one branch first.

The timeline counter advances on every strobe of a branch in use (in variant
D the two strobes coincide), so it keeps counting on the survivor when a
branch drops out. While no branch is in use but the running set (below) is
not empty, it advances on the strobes of the branches in the set. All sample times below are counts of this timeline,
starting at 0 with the first strobe after a reset or soft restart.

A pulse on fs[b].lost removes branch b at once. If the branch has a partial
window, win.abort[b] is pulsed, its remaining samples are not sent, and the
window continues on the other branch with desc.branches cleared for b and
desc.disc.branch_set set. From the next sample the branch's part of the
delay-memory word is written as zero. The running sums need no flush at this
change, or at any change of the correlated set, because every term is formed
from the stored words and leaves the sums exactly as it entered them. A lost
branch stays out until a commit lands (cfg.land) with its enable bit set. Its
down-converter also holds the loss until the branch is disabled, so firmware
brings a lost branch back with two commits, one that clears its enable bit
and one that sets it again.

The down-converter of a branch whose strobes stop keeps counting the 6-cycle
slots and repeats its last sample in every slot without a strobe, so its NCO,
decimators and interpolator stay on the timeline of the other branch. A
branch that rejoins therefore delivers its samples in the same cycles and
for the same instants as the other branch, and its window samples equal those
of the other branch when both take the same ADC data.

The branches in use since the last flush form the running set. A branch
leaves the set when it is declared lost or when a landing clears its enable
bit, and it joins the set again when it is next in use. A branch whose
strobes pause for fewer missed slots than BRANCH_LOSS (cfg.cfg.loss_strobes)
stays in the set during the pause, although it is not in use then. When every
branch in the set pauses, the fs samples that their down-converters repeat
during the pause carry the timeline, so the windows keep their place. The
window that takes those samples holds repeats for the length of the pause and
is not flagged.

When the last branch leaves the running set, no strobe remains to advance
the timeline, so the run ends. acq.dropout pulses for one cycle, in the cycle
of stat.ev_branch_lost when the cause is a loss, or in the cycle after
cfg.land when it is a disable. The unit is flushed in that cycle as by a soft
restart (next paragraph). A window that is open then has already lost its
last branch. When a branch had sent the last beat of the window before, the
window ends with sync.boundary in the cycle after acq.dropout and jcs_fft
reads that branch out. Otherwise it is cut: its branches end with win.abort, it has
no sync.boundary, and stat.ev_window_cut counts it as a window and as a
flushed drop (section `Window port and descriptor`_). A landing comes only
while no window is collected, so a disable ends the run between windows.
From the cycle after acq.dropout, or after that boundary, sync.running and
sync.collecting are low and the state is SEARCH, and stat.pair_valid is low
one cycle later. jcs_loop
takes acq.dropout as a lost lock (loop.rst, section "Synchronization
sequence"). In variant D the
run ends when both branches are lost in the same cycle, or when the survivor
of an earlier loss is lost. The loss of one branch of two leaves the run
going on the other branch, as described above.

A branch that returns after the end of a run is in use at its first strobe as
a candidate, as after a reset. The timeline restarts at 0 with that strobe,
the delay memory reads as zero until rewritten, and the pair is acquired
afresh within the budget of section `Acquisition time in SEARCH`_, counted
from that strobe. No sample, sum, peak or window position from before the
loss is used. A lost branch returns after the two commits described above
or after a soft restart. A disabled branch returns after a commit that sets
its enable bit.

A pulse on cfg.restart, or cfg.cfg.enable low, flushes the unit. The delay
memory contents are kept but read as zero until rewritten, the sums, trackers
and state machine return to their reset state, open windows are aborted and the
timeline restarts at 0.

Correlator
==========

Input scaling and terms
-----------------------

The correlator width differs between the variants. Variant S keeps the whole
16-bit fs sample in the delay memory and takes x = floor(s / 16) as 12-bit I
and Q when it reads it. For a pair of samples a (the later) and b (N samples
earlier), it forms the term

.. math::

   p_{re} = \lfloor (a_I b_I + a_Q b_Q) / 16 \rfloor, \quad
   p_{im} = \lfloor (a_Q b_I - a_I b_Q) / 16 \rfloor, \quad
   e = \lfloor (|a|^2 + |b|^2) / 16 \rfloor

so p = a b* with 21-bit components and e is its 21-bit energy.

Variant D reduces both branches to 9-bit I and Q before the write,
x = sat(floor((s + 64) / 128)) with saturation to +-255, and packs the two
complex samples into one 36-bit word. A branch that is not correlated at that
sample is written as zero. Its terms are exact,

.. math::

   p = \sum_b a_b b_b^*, \qquad e = \sum_b (|a_b|^2 + |b_b|^2)

with 20-bit components. The width was chosen as the largest that fits two
complex samples into the 39-bit word of fakeram7_2048x39, so the delay memory
keeps its five macros. At the nominal fs level of about 4096 LSB RMS per
component a 9-bit sample carries 32 LSB RMS and saturates at 8 times that,
and a branch 20 dB lower still has 3 LSB RMS. The products need no truncation
to fit the 32-bit sums. Variant S keeps its 12-bit width because its delay
memory holds one branch at full width in the same five macros, and its
behaviour and tests are unchanged.

Both variants form the energy of a branch as 2 Re(a b*) + |a - b|^2, which
equals |a|^2 + |b|^2 exactly and takes two squares instead of four.

Variant D also keeps the correlation of branch 1 alone in a second set of
twelve sums. The correlation of branch 0 is the difference of the two.

Running sums
------------

Pair k = 4 mode + guard has N = 2048 << mode, Ng = N >> (2 + guard) and
period L = N + Ng. At sample n its sums are

.. math::

   \gamma_k(n) = \sum_{j=n-N_g+1}^{n} p(x_j, x_{j-N}), \qquad
   E_k(n) = \sum_{j=n-N_g+1}^{n} e(x_j, x_{j-N})

held as 32-bit two's complement (gamma) and 32-bit unsigned (E) registers.
Each sample adds the entering term of its mode and subtracts the leaving term
p(x_{n-Ng}, x_{n-Ng-N}) of the pair. A sample older than the number of samples
written since the last flush reads as zero, which makes the leaving term equal
to the term that entered, so the sums never drift. The 32-bit width holds the
largest sum of 2048 full-scale terms.

Every sample updates the twelve pairs in order on consecutive cycles, so each
kind of sum is held in a ring of twelve registers that turns one place per
update. The pair being updated is at the head and its new sum enters at the
tail, where the metric pipeline reads it in the next cycle. Between samples
the ring rests with pair k in entry k. The ring needs no read multiplexer and
no write decoder, and a reset or flush clears every entry.

Delay memory schedule
---------------------

The delay memory is one jcs_ram_sp of 10,240 words, five fakeram7_2048x39
macros when mapped in either variant. A word holds 32 bits in variant S (I in
[31:16], Q in [15:0]) and 36 bits in variant D (branch b in [18b+17:18b], I
above Q). Each sample, which in variant D carries both branches, uses 21
accesses on consecutive cycles, grouped by sample age so that ages shared by
several pairs are read once. The table gives the schedule.

=========== ================================ ===============================
Slot        Age read                         Use
=========== ================================ ===============================
0 to 4      64, 128, 256, 512, 1024          x(n - Ng) registers
5 to 7      2048, 4096, 8192                 entering term of modes 1 to 3,
                                             slot 5 also x(n - 2048)
8 to 19     Ng + N of pair 0 to 11           leaving term of the pair
20          write of x(n)                    oldest word (age 10,240)
=========== ================================ ===============================

A sample is accepted in the cycle after its strobe, and its accesses occupy the
sequencer for the next 21 cycles, so the next strobe may come 22 cycles after
it at the earliest. A Farrow repeat gives 24. A sample that arrives while the
accesses of the previous one are pending is not taken, and the bound checker
flags it (a_sample_spacing).

Metric
======

For every updated sum the metric pipeline computes

.. math::

   \rho_k(n) = \frac{2 |\gamma_k(n)|}{E_k(n)}, \qquad
   \theta_k(n) = \arg \gamma_k(n)

with rho in Q0.16 (1.0 saturates to 0xFFFF) and theta in ANG_W = 18 bits per
turn. In variant D gamma and E are the sums over the branches, so the angle,
and with it the fractional carrier offset, comes from the summed correlation.
The two tuners share one local oscillator and one sampling clock, so the
branches turn gamma by the same angle. Rho is 0 while fewer than N + Ng
samples have been written since the last flush and while E < E_min. The floor
is E_min = 64 Ng in variant S, the level at which the term truncation starts
to dominate, so a signal must reach about 256 LSB RMS per component at the fs
port to be acquired. In variant D it is E_min = 4 Ng, about 128 LSB RMS per
component on one branch. The pipeline has no divide operator:

1. The energy is normalized by its leading zeros (at most 19 in variant S and
   23 in variant D), and the top
   17 bits of the shifted gamma components and the top 16 bits of the shifted
   energy are kept.
2. A 16-iteration vectoring CORDIC, two iterations per stage, gives the
   magnitude (gain 1.6468) and the angle.
3. The magnitude is multiplied by 39797 (2^16 / 1.6468) to remove the gain.
4. A restoring divider, two quotient bits per stage, divides 2|gamma| by the
   energy to 16 fractional bits.

Detection
=========

Peak trackers
-------------

Each pair runs one tracker on its own metric, in sample order. The threshold
factor is f = cfg.acq.threshold / 256, taken from a register that follows
the configuration one cycle later. The run threshold of pair k is
T_k = floor(f P_k), where P_k is the last peak the pair emitted. The tracker
holds a candidate peak and the run of samples at or above T_k around it:

* a sample above the candidate becomes the candidate, with the run it belongs
  to (or itself if it is below T_k);
* later samples at or above T_k extend the candidate's run until the first
  sample below T_k closes it;
* when the candidate is L/2 samples old it is emitted as a peak, and the
  tracker starts again from the next sample.

The run is clipped to Ng samples either side of the candidate, because noise
near the threshold can stretch it far from the pulse. The pulse center of an
emitted peak is start + floor((end - start) / 2) of the clipped run, or the
candidate's own position for the first peak of a pair (P_k = 0). For the
correct pair the center is the last sample of a symbol.

The trackers and the streaks below hold their state in rings like those of
the running sums. The tracker ring turns as each metric passes the first
stage of the tracker pipeline, and the streak ring turns five stages later
for every pair, whether it emitted a peak or not. The run threshold is
written one cycle after its pair left the head, into the entry that the pair
then holds. Both rings rest before the next sample starts, and the threshold
G and the qualification, which compare all twelve pairs, read them there.

Threshold and confirmation
--------------------------

A peak is valid when its metric is nonzero and at least floor(f G), where G
is the largest P_k over all twelve pairs at the start of the sample. The
threshold follows the signal, so noise peaks of short-guard pairs fall below
it once a real correlation exists.

Each pair keeps a streak. A valid peak whose pulse center lies within Ng/4
samples of the previous peak's projection plus L extends it. Any other valid
peak starts a new streak, and an invalid peak clears it. The projection
follows the pulse center of the first peak of the streak in steps of L. The
streak also keeps two averaging sums. The position of the candidate (the
highest metric sample) of each of the first 8 peaks is added to the placement
sum as its deviation from the projection, and the angle of each of the first
A = 2^min(average, 3) peaks (cfg.acq.average) to the angle sum.

A pair qualifies when its streak holds at least Q = max(cfg.acq.confirm, A, 2)
peaks and no other pair whose streak holds two or more peaks (at the start of
the sample) has a higher last peak. Pairs with the wrong guard in the right
mode correlate as strongly but their peaks move by the guard difference every
period, so they never build a streak.

Averaging and fractional offset
-------------------------------

For a qualifying pair whose streak holds K peaks, the averaged peak position
and angle are

.. math::

   c = c_{proj} + \left\lfloor \frac{R_M}{2^{16}} \sum_{i=0}^{M-1} (m_i - p_i) \right\rfloor,
   \qquad
   \bar\theta = \theta_0 + \left\lfloor \frac{1}{A} \sum_{i=1}^{A-1}
   \mathrm{wrap}(\theta_i - \theta_0) \right\rfloor

where M = min(K, 8), m_i is the candidate position of peak i of the streak,
p_i its projection (p_0 is the pulse center of peak 0), c_proj the projection
at the latest peak, R_M = round(2^16 / M) and theta_i the angle at the
candidate of peak i with the NCO correction then in force added back,
theta_i = arg gamma + (ctl.nco_corr << mode) in ANG_W units. With the values at reset (confirm 3, average 1) the
positions of all three peaks that confirm the pair are averaged, so the
placement costs no extra symbol.

The placement takes the candidate and not the pulse center. The metric is a
triangle of half-width Ng whose apex is sharp at the position of each path,
while its noise changes by one product term per sample. The apex therefore
moves by a few samples at 5 dB SNR, whereas the crossings of the threshold
at half height move by tens of samples in the long guards. With multipath the
highest apex is that of the strongest path. The timing loop's set-point
refers to the path that the timing error holds (pilot.rst, sections "Timing
error" and "Delay-profile scanner"), which of two paths of nearly equal power
can be either. The pulse center
still drives the streak, because it stays put when two paths of nearly equal
power take turns at the top.

A carrier offset of epsilon carrier spacings turns gamma by 2 pi epsilon, so
the fractional offset as an NCO word (one carrier spacing = 2^(18 - mode) LSB)
is

.. math::

   \mathrm{frac\_word} = (\bar\theta - (c \ll \mathrm{mode})) \gg \mathrm{mode}

where c is ctl.nco_corr at the report and the difference is taken modulo one
turn (18 bits), followed by an arithmetic shift sign-extended to 32 bits,
within ±0.5 carrier spacing. frac_word is therefore the offset left under the
correction in force when it is reported, even when the carrier loop moved
the correction during the streak, and a pair confirmed again reports what is
left after its earlier value was added. A positive word raises the NCO
frequency and moves a positive residual offset to DC.

Pulse extent
------------

While the windows run, every valid peak of the running pair pulses
acq.pulse_valid with acq.pulse_lead and acq.pulse_trail, the number of
samples of the peak's run before and after its candidate, each clipped to Ng.
The run is the stretch around the candidate where the metric stays at or above
f times the pair's previous peak (half the peak at reset). A path later than
the strongest one adds a weaker triangle after the apex and lengthens the
trailing side. An earlier path lengthens the leading side. The table gives
the values of the unit test in mode 3 with guard 1/4, where the delay profile
cannot tell these two channels apart.

=============================================== ============ =============
Channel (second path at -6 dB)                  pulse_lead   pulse_trail
=============================================== ============ =============
single path, no noise (expected)                1024         1024
path 1600 samples after the strongest           914 to 1023  1312 to 1504
path 1131 samples before the strongest          1342 to 1414 780 to 942
=============================================== ============ =============

jcs_loop takes the side of an ambiguous profile path from the sign of
pulse_trail minus pulse_lead. Both values hold until the next report.

Stronger branch
---------------

In variant D every metric sample carries a flag that is set when
|gamma_1|^2 > |gamma_0|^2 for that pair and sample. Both squares are formed
from the top 16 bits of the four components after one common left shift, and
a tie gives branch 0. The tracker keeps the flag of its candidate with the
candidate, so the flag of a qualifying peak belongs to the candidate of that
peak. acq.peak_branch carries it with acq.confirmed and acq.change. It is the
branch whose own guard correlation is the larger at the confirmed peak, which
is the branch that carries the signal when the other one has noise only. The
comparison uses the correlation and not the energy E, because a dead antenna
behind a strobing ADC can deliver as much noise energy as a live one.
jcs_loop makes it ctl.primary, and jcs_pilot runs the integer offset search
and the pattern phase on that branch alone until the pilot coherence of each
branch is known (pilot.rst, section "Integer carrier offset"). In variant S
acq.peak_branch is 0.

State machine
-------------

The unit has two states. In SEARCH, the first qualifying pair is confirmed:
acq.confirmed pulses with mode, guard, frac_word, metric (the peak, Q0.16) and
peak_branch, the window generator starts and the state becomes RUN. Detection keeps running
in RUN. A qualifying pair other than the running one pulses acq.change with its
values, once per new pair, and stat.ev_pair_change with it. The windows keep
their pair until jcs_loop pulses acq.reacquire, which aborts any open window,
stops the generator and returns to SEARCH with the trackers intact, so the new
pair is confirmed at its next peak. A soft restart and the end of a run
(acq.dropout) return to SEARCH with everything flushed.

Window generator
================

Placement
---------

The first window starts at sample c + L + Ng/2 + 1, which is Ng/2 samples into
the guard of the strongest path's symbol after the next pulse. That is the
set-point of the timing loop with a guard-centering offset r of 0, so the loop
starts with a small error. With an echo later than Ng/2 the window starts
inside the echo's guard, and guard centering moves it into the ISI-free part
before LOCKED. Window n holds N consecutive samples, and the gap to window
n+1 is Ng + s_n samples, where s_n is the shift applied at boundary n.

Shifts and A(n)
---------------

ctl.cmd_valid while the generator runs stores ctl.shift, ctl.step and
ctl.timing_jump, and the latest command before a boundary is applied there.
cmd_valid can be a pulse or a level held up to sync.boundary, as jcs_loop
gives it. A command must arrive at least two cycles before sync.boundary to
apply at that boundary, and cmd_valid in the cycle before sync.boundary and
in the cycle of sync.boundary is ignored, so a held command is applied once
and a boundary without a new command applies a shift and a step of 0.

The applied shift is max(ctl.shift, -Ng), and the part below -Ng is dropped,
not carried. Positive shifts are applied as given. At boundary n

.. math::

   A(n+1) = (A(n) + 4096 s_n + \mathrm{step}_n) \bmod (4096 N)

with A(0) = 0. The boundary carries s_n on sync.shift_applied, step_n on
sync.step_applied, A(n+1) on sync.acc and the number of the ended window on
sync.symbol, all valid with sync.boundary.

sync.running is set with acq.confirmed and cleared by acq.reacquire, the end
of a run (acq.dropout), a soft restart or a reset. sync.mode and sync.guard give the pair of the running
windows.

Window port and descriptor
--------------------------

For every sample of a window, one beat per branch in the window's set is sent
on win, branch 0 first, in consecutive cycles. A beat carries the branch, the
sample index in the window (0 to N-1), first on index 0, last on index N-1 and
the fs sample unchanged. sync.boundary pulses one cycle after the last beat of
the window, and sync.collecting is high from the cycle before the first beat
through the cycle of sync.boundary. When the last beat of a branch is replaced
by win.abort, sync.boundary follows the abort by one cycle. A window that is
cut by acq.reacquire, a soft restart or cfg.enable low ends with win.abort
for its open branches in the next cycle instead, and sync.collecting and
sync.running stay high through that cycle. A window whose last branch is lost
ends with win.abort two cycles after fs[b].lost, in the cycle of acq.dropout,
with both flags still high.

A window that no branch completed and that is cut by acq.reacquire or by the
end of a run pulses stat.ev_window_cut two cycles after the cut, the latency
of stat.ev_window after a boundary. jcs_csr counts the pulse in CNT_WINDOWS
and in CNT_DROP_FLUSH, so the window leaves as one counted drop. A window cut
by a soft restart or by cfg.enable low is not counted, because the flush
empties jcs_fft and jcs_eq as well. A window that a branch completed before
acq.reacquire (variant D, the other branch still collecting) is not counted
either, while jcs_fft still reads that branch out.

The descriptor is registered with the first sample and held until the next
window, except at an abort. The table gives its fields.

=================== =========================================================
Field               Value
=================== =========================================================
symbol              window count since confirmation, from 0
mode, guard         confirmed pair
shift               s of the boundary before this window (0 for the first)
acc                 A(n) of this window
generation, bank    cfg.cfg.generation and cfg.cfg.bank at the first sample
branches            branches in use at the first sample, less aborted ones
pattern             window count since confirmation modulo P of the bank
disc.restart        first window after confirmation
disc.commit         generation differs from the previous window's
disc.branch_set     set differs from the previous window's, or a branch aborted
disc.timing         a timing jump at the boundary before this window
disc.lock, drop     0 (set downstream)
=================== =========================================================

The pattern period P is spacing / shift of the pilot bank that the window
takes (cfg.pilot[cfg.cfg.bank]), one of 1 to 4, and it is 1 when the spacing
is not 1 to 4 times the shift. The generator keeps the window count modulo 12,
a multiple of every period, and reduces it to P for each window. The count
restarts at 0 with the first window after confirmation and runs on when the
16-bit symbol number wraps, so the scattered-pilot phase never jumps there. A
bank with another P continues from the same count.

A window carries disc.timing when the shift applied at the boundary before it
is larger than 8 samples either way, or when the command applied there came
with ctl.timing_jump set. jcs_loop sets that bit when the measured error
jumped, which a channel step causes without a large shift.

Status
======

The table lists the status outputs, all registered.

================== ==================================================
Signal             Value
================== ==================================================
mode, guard        pair of the running windows
pair_valid         state RUN
window_offset      A(n) of the current window
branch_active      branches in use
ev_branch_lost     pulse, a branch declared lost
ev_pair_change     pulse with acq.change
ev_window          pulse with sync.boundary
ev_window_cut      pulse, a window cut by acq.reacquire or acq.dropout
================== ==================================================

Timing
======

The table gives the latencies in clock cycles, counted from the cycle in which
fs[b].valid is high or from the event named.

=============================================== ===========================
Event                                           Latency (cycles)
=============================================== ===========================
first window beat (branch 0, branch 1)          3, 4
sync.boundary after the last window sample      4 (S), 5 (D)
acq.confirmed or acq.change after the sample    52 + pair index (S),
at which the qualifying peak is emitted         53 + pair index (D)
acq.dropout and stat.ev_branch_lost after       2
fs[b].lost of the last branch of the set
acq.dropout after cfg.land that clears the      1
enable bit of the last branch of the set
=============================================== ===========================

Acquisition time in SEARCH
==========================

Confirmation in SEARCH takes a bounded number of symbols of the received pair.
The table gives the budget for Q = 3 and A = 2, the values of the tests.

=============================================== ====================
Step                                            Symbols (at most)
=============================================== ====================
fill the delay span of the pair (N + Ng)        1
wait for the first complete pulse               1
Q - 1 further pulses                            2
emission delay of the last peak (L/2)           0.5
total to acq.confirmed                          4.5
first window start after acq.confirmed          0.5 + Ng/2 samples
=============================================== ====================

This leaves at least seven symbols of the twelve-symbol acquisition target to
FREQ, PHASE and TRACK. After a change of guard by the broadcaster the old pair
loses its streak at the first new symbol and the new pair qualifies within
Q + 0.5 symbols of the change, which acq.change reports. After acq.reacquire
the new pair is confirmed at its next peak, one period later, so the new
windows start within Q + 2 symbols of the change.

First window from the delay memory
----------------------------------

The first window could be taken from the symbol that follows the confirming
pulse, which would start the windows one symbol earlier. At acq.confirmed,
L/2 after that pulse, the first N/2 samples of this symbol's window have
already passed and are held in the delay memory. This has not been built, for
the following reasons:

* The window port delivers every beat a fixed 3 or 4 cycles after its strobe,
  and jcs_fft collects windows from that live stream. A replayed half window
  arrives in bursts faster than Fs, so the port contract and the collection
  in jcs_fft would change.
* The single-port delay memory has 27 free cycles per sample at the nominal
  cadence but only 3 at a Farrow repeat, so the replay needs an arbiter and a
  catch-up schedule with its own bound and assertion.
* In variant D the memory holds 9-bit samples. The first window would then be
  quantized to 9 bits for its first half while its second half and every later
  window carry 16 bits, and it would differ from the model's first window.

The gain is one symbol of the twelve-symbol acquisition budget, which the
top-level lock time needs (top_uc3 in the known issues). It is left for a
change that covers the window port, jcs_fft and the model together, because
the timeline of every later window moves with it.

Verification
============

The testbench (dv/unit/acq) feeds Fs samples from files written by its own
NumPy generator (ISDB-T-like symbols with the invented pilot set, AWGN with the
SNR taken over the full Fs band, a carrier offset and a random start). Expected
values come from a floating-point reference of the algorithm above
(dv/unit/acq/acq_ref.py). The bound checker jcs_acq_ring_chk asserts that
every sample visits the twelve pairs in order on consecutive cycles at the
sums and at the trackers, and that the rings rest when a sample starts. Checks compare the design's first window start with
the reference within 2 samples, frac_word within 2.5e-4 carrier spacing, the
metric within 64 LSB, the window start against the generated guard (within
[0, Ng] of its start) and the frac offset against the generated offset within
0.05 carrier spacing. The emitting sample must lie within 3 samples of the
reference's. In acq_dual a farther one passes when the reference metric at the
design's candidate is within 8 LSB of the reference's candidate, because the
quantized metric can rank two such samples either way. The table lists the
tests.

=================== ========================================================
Test                Content
=================== ========================================================
acq_detect          12 pairs, 2 seeds, 5 dB, levels over 26 dB, samples
                    24 cycles apart
acq_cadence         Farrow cadence of 48 cycles with repeats (24) and skips
                    (72), and samples 22 cycles apart, checker on
acq_guard_change    mode 2, guard 1/16 to 1/4 while running, loop stand-in
                    answers acq.change with acq.reacquire
acq_ppm             +20 ppm in mode 3 guard 1/8 and -20 ppm in mode 2 guard
                    1/16, a guard change at -20 ppm in mode 1 (1/32 to 1/8)
                    and at +20 ppm in mode 2 (1/8 to 1/32), Farrow cadence
                    with repeats and skips, a_sample_spacing on
acq_echo            two-path channel, echo of -3 dB at Ng/2, modes 2 and 3 with
                    guard 1/8, window start checked against the ISI-free part
acq_shift           one-cycle commands and commands held up to
                    sync.boundary, shifts of +5, -3, -300 (clipped to
                    -256), -256, +37, -2048 (clipped), +1000 and steps, no
                    command from window 10 on, a commit in between,
                    disc.timing after every shift beyond 8 samples and after
                    a command of +2 with ctl.timing_jump
acq_branch_loss     variant D, loss of branch 1 and of branch 0 mid-window
acq_rejoin          variant D through two jcs_ddc fed the same ADC data,
                    branch 1 misses 1003 strobes, is lost, disabled and
                    enabled again, once with its strobes back long before
                    the commit and once 10 strobes before it and 40 before a
                    window, every window sample of branch 1 equal to branch
                    0's, no strobe skew, warm-up of at least 31 samples
acq_dropout         mode 1 guard 1/4, the only branch lost in the middle of
                    window 1 and Ng/4 after its boundary, back after two
                    commits 2 and 2.5 symbols later, one acq.dropout with
                    stat.ev_branch_lost, win.abort in its cycle mid-window
                    and none between windows, sync.running and
                    sync.collecting low in the next cycle, no window until
                    a new confirmation, which is checked against the
                    reference of the samples from the return as after a
                    restart (window 0 with disc.restart), and the same with
                    the branch disabled by a commit Ng/4 after the boundary
                    (acq.dropout in the cycle after cfg.land)
acq_dropout_d       variant D, both branches lost together mid-window and
                    between windows, as in acq_dropout
acq_pause           the only branch inactive, not lost, for 1 sample in one
                    window and 3 in the next, every window spacing N + Ng
                    (acq_pause_d with both branches of variant D)
acq_dropout_edge    every branch lost 1 to 4 cycles after the last sample
                    of a window, the window ended by exactly one boundary
                    (after a last beat) or one cut (without one), in
                    variant S and, as acq_dropout_edge_d, in variant D
acq_branch_quality  variant D, branch 0 noise only and marked bad, branch 1
                    noise only with no branch marked, branch 0 fading to
                    noise while running and marked bad at the fade, branch 0
                    noise only with both marked good, confirmation within 6
                    symbols and peak_branch on the signal branch
acq_dual            variant D against the reference of the summed
                    correlation: branch 0 at noise only (pairs 1 and 10),
                    branch 1 at noise only (pairs 6 and 3), both branches at
                    5 dB with independent noise (pairs 5 and 8), noise at the
                    signal's level, pair, first window, frac_word, metric and
                    peak_branch checked
acq_reacquire       acq.reacquire in mid-window, abort inside the collecting
                    span (a_abort_collecting), pair confirmed again within
                    one symbol, first window within 4 samples of Ng/2
acq_reset           rst_n in mid-window, sample in the first cycle after it
acq_restart         cfg.restart in mid-window, sample in the next cycle
acq_spacing_assert  samples 20 cycles apart must trip a_sample_spacing
acq_pulse_side      mode 3 guard 1/4 at 15 dB, -6 dB path 1600 samples after
                    or 1131 before the strongest one, pulse extents against
                    the reference within 8 samples, the side from trail minus
                    lead beyond Ng/8, first window within 4 samples of Ng/2
                    after the strongest path
acq_frac_corr       mode 2 guard 1/16 to 1/4 at 5 dB, true offset 1.37
                    spacings, NCO correction of 1.9 spacings held, then moved
                    to 1.6 spacings between the second and third peaks of the
                    new pair, frac_word against the offset left under the
                    correction and against the reference
acq_pattern         mode 1 guard 1/32, symbol counter preset to 65,530 after
                    the first window by the testbench, P = 3 across the wrap,
                    then P = 4 after a commit that switches the bank
acq-sweep           12 pairs, 6 seeds each (use case 3 count), outside CI
acq-sweep-d         variant D, 12 pairs, 6 seeds each, the other branch at
                    noise only, outside CI
=================== ========================================================

The table gives the measured results.

================================================ =========================== ===================
Result                                           Value                       Target
================================================ =========================== ===================
correct pair within 6 symbols (make acq-sweep)   72 of 72 trials             95%
correct pair within 6 symbols (acq_detect)       24 of 24 trials             95%
confirmation time, mean (make acq-sweep)         4.00 symbols                4.5 symbols
confirmation time, maximum (make acq-sweep)      4.48 symbols                4.5 symbols
new guard confirmed after a change               4.50 symbols                16 symbols
(acq_guard_change)
first window from Ng/2 into the guard, mean      -0.3 samples                none
(make acq-sweep)
first window from Ng/2 into the guard, RMS       1.2 samples                 none
(make acq-sweep)
first window from Ng/2 into the guard, worst     +7 samples                  none
(make acq-sweep)
variant D, correct pair within 6 symbols, one    6 of 6 trials               95%
branch at noise only or both at 5 dB (acq_dual)
variant D, confirmation time (acq_dual)          3.48 to 4.20 symbols        4.5 symbols
variant D, peak_branch on the signal branch      7 of 7 trials               every trial
(acq_dual, acq_branch_quality)
variant D, correct pair within 6 symbols, one    71 of 72 trials             95%
branch at noise only (make acq-sweep-d)
variant D, every check of acq_dual passed        69 of 72 trials             none
(make acq-sweep-d)
variant D, confirmation time, mean and maximum   3.94 and 4.47 symbols       4.5 symbols
(make acq-sweep-d)
================================================ =========================== ===================

The sweeps run with ``make acq-sweep`` and ``make acq-sweep-d``. The variant
D sweep takes the twelve pairs with six seeds each, the signal at 5 dB on
branch 0 or 1 by the seed and noise of the same level on the other. Its
trial of mode 1 guard 1/32 (seed 26) found no pair within 8 symbols, and two
trials (mode 2, guards 1/32 and 1/4) gave a frac_word 55 and 35 LSB from the
reference,
beyond the 33 LSB of 2.5e-4 carrier spacing, and within 0.011 carrier spacing
of the generated offset. The time of the full acquisition
(SEARCH to LOCKED) is measured at the top level and is not covered here. At
the top level a variant D receiver whose branch 0 has noise only locks and
gives an MER of 20.27 dB against the model's 20.26 dB (make
run-top_d_quiet_b0).
