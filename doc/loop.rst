==============================
Loop unit (jcs_loop)
==============================

.. sectnum::

Design
======

jcs_loop runs the synchronization state machine and closes the timing and
carrier loops. It takes the acquisition results of jcs_acq, the corrections
actually applied at each symbol boundary and the per-symbol measurements of
jcs_pilot. It drives the carrier correction of the NCO, the Farrow rate, the
window shift and Farrow phase step of the next boundary, the guard-centering
offset r and the scattered-pilot pattern phase.

The loops run once per symbol. The error of symbol n arrives after boundary n
and before boundary n + 1, the controller answers within about 100 cycles, and
its commands take effect at boundary n + 1, so they are first seen in the error
of symbol n + 2. Every product is computed in one shared multiplier by a small
sequencer (jcs_loop_calc), which is why a whole symbol of time is not needed.

.. code-block:: text

    acq.confirmed, change ----------------------+
    sync.boundary, shift/step_applied --> bookkeeping (a, c history)
                                                |
    err.* --> snapshot --> jcs_loop_calc --------+--> next values --(boundary)--> ctl.nco_corr, rate, r
                  |        (jcs_loop_mul)       +--> ctl.cmd_valid, shift, step (cleared at boundary)
                  +--> jcs_loop_lock x 3 --> state machine --> ctl.state, sp_phase, acq.reacquire, stat.*

The unit has four modules, listed in the table.

=============== ===================================================================
Module          Contents
=============== ===================================================================
jcs_loop        state machine, event handling, boundary bookkeeping, output registers
jcs_loop_calc   timing controller, Farrow rate estimator, guard centering, carrier PI
jcs_loop_mul    shared multiplier, signed 32-bit by unsigned 16-bit, rounding shift
jcs_loop_lock   one lock detector with counts and hysteresis
=============== ===================================================================

Ports
=====

The table lists the interface signals the unit uses. Every output leaves a
register.

=============== ============== ===================================================================
Port            Direction      Signals used
=============== ============== ===================================================================
clk, rst_n      in             48 Fs clock, synchronous reset, active low
cfg             jcs_cfg_if     cfg.enable, gain_force, gain_acq, gain_trk, delay, lock; restart
acq             jcs_acq_if     confirmed, change, dropout, mode, guard, frac_word, peak_branch,
                               pulse_valid, pulse_lead, pulse_trail in, reacquire out
sync            jcs_sync_if    boundary, symbol, shift_applied, step_applied
err             jcs_err_if     every field
ctl             jcs_ctl_if     every field (out), primary and profile_symbols included
stat            jcs_stat_if    state, lock_timing, lock_carrier, lock_pattern, ev_lock, ev_unlock,
                               carrier_offset, timing_rate, guard_offset (out)
=============== ============== ===================================================================

The status outputs repeat the control outputs. stat.state is ctl.state,
stat.carrier_offset is ctl.nco_corr, stat.timing_rate is ctl.rate and
stat.guard_offset is ctl.r. acq.metric is not used.

Synchronization sequence
========================

The state machine has the five states of the table. ctl.state carries the
state encoding of jcs_pkg.

======== ========================================== ================================================ ============
State    Work of the loop unit                      Exit                                             Time-out
======== ========================================== ================================================ ============
SEARCH   nothing, loops cleared, carrier kept       acq.confirmed: acq.frac_word added to nco_corr   none
                                                    at once, pair latched, to FREQ
FREQ     wait for the integer offset                err.ioff_ok: ioff * 2^(18-m) added to nco_corr   4 windows
                                                    at the next boundary, to PHASE, or to TRACK
                                                    when err.phase_ok comes in the same record
PHASE    wait for the pattern phase                 err.phase_ok of a symbol windowed after the      5 windows
                                                    integer correction: sp_phase latched, to TRACK
TRACK    loops with the acquisition gain set        all three lock detectors asserted, a clean       16 windows,
         (unless forced), guard centering           profile used by guard centering and guard        32 while
                                                    centering settled, to LOCKED                     carrier and
                                                                                                     pattern are
                                                                                                     locked
LOCKED   loops and guard centering with the         a lock detector deasserted or acq.dropout, to    none
         tracking gain set (unless forced)          SEARCH
======== ========================================== ================================================ ============

A time-out counts the boundaries seen in the state and returns to SEARCH. The
longer TRACK time-out applies at a boundary where the carrier and pattern
detectors are both locked, so a signal loss still ends TRACK after 16 windows
while guard centering gets the time of `TRACK budget`_. Four
further events return to SEARCH from any state: acq.dropout (the run ended
because no branch remains in use, acq.rst), acq.change (another pair
confirmed while running), cfg.restart and cfg.enable low. Every return to
SEARCH from another state pulses acq.reacquire for one cycle, and stat.ev_unlock
is pulsed when it leaves LOCKED because of a lost lock, acq.dropout or
acq.change. A return caused by cfg.restart or cfg.enable pulses no ev_unlock.
stat.ev_lock is pulsed on entry to LOCKED. acq.confirmed is taken only in
SEARCH with cfg.enable set and acq.dropout low, and acq.change only outside
SEARCH.

acq.dropout therefore has the effects of a lost lock. The state is SEARCH in
the cycle after the pulse, and in that cycle acq.reacquire pulses when the
state was not SEARCH and stat.ev_unlock pulses when it was LOCKED, so
IRQ_RAW.UNLOCK is set and CNT_LOCK_LOSSES counts one (registers.rst). From
FREQ, PHASE or TRACK the return is that of a time-out, without ev_unlock. As
at any lost lock, the loops, the commands and the lock detectors are cleared
and ctl.nco_corr is kept. The returning branch is acquired from SEARCH through
FREQ, and the first pass of jcs_eq after the return starts outside TRACK and
LOCKED, which clears the warm-up count and the noise power of every branch
(eq.rst, section "Noise power").

The same holds when a commit clears the enable bit of the last branch in use.
When that commit lands at a boundary, the symbol of the window that ended
there is dropped as unlocked, because its pass starts after the return to
SEARCH.
Firmware that stops the block without these events clears CTRL.enable
instead. cfg.restart or cfg.enable low in the cycle of acq.dropout takes
precedence, so no ev_unlock is pulsed and ctl.nco_corr is cleared.

Entering SEARCH clears ctl.rate, ctl.r, the command, the pattern phase, the
correction history, the guard-centering hold and the lock detectors in the
same cycle, and sets ctl.branch_good to all ones. ctl.nco_corr is kept (with the
update of a boundary in the same cycle), because jcs_acq measures the
fractional offset of the next pair against the correction in force, and the
next acq.confirmed adds acq.frac_word to it. rst_n, cfg.restart and
cfg.enable low clear ctl.nco_corr. No window is collected
then, so no symbol is disturbed. Entering TRACK clears the lock detectors, the
slope history and the carrier integrator input, and marks the next timing
update as the first.

ioff_ok and phase_ok low mean that jcs_pilot found no result with enough
margin over the runner-up. The state then waits for the record of the next
symbol, until its time-out.

A FREQ record that carries phase_ok together with ioff_ok gives the pattern
phase for the carriers after the integer correction, and the state passes
straight to TRACK. If that record also has terr_ok, its timing error is taken
as the first timing update in the cycle after the entry. When ioff is not zero,
the record of the next window is ignored in TRACK (no update, no lock detector),
because that window was collected with the old NCO word. Its number is
sync.symbol at the first boundary after the entry. The carrier error of the
window after it compares it with that window, so it is not used either (no
carrier update, no carrier lock detector), even when jcs_pilot marks it valid.

When PHASE is used, jcs_pilot reports phase_ok for every symbol it processes
there. The window that is being collected when the integer correction lands
(its number is sync.symbol at the first boundary in PHASE) was taken with the
old NCO word, so its phase_ok is ignored.

Acquisition timeline
--------------------

LOCKED must be reached within 12 symbol periods T = N + Ng from the first
sample. jcs_acq pulses acq.confirmed at most 4.5 T after the first sample and
starts window 0 half a period later, so boundary k (the end of window k) falls
at most (6 + k) T after the first sample. The record of window k arrives a
fraction lambda of a period after boundary k (lambda < 1, the time taken by
jcs_fft and jcs_pilot). A command computed from that record takes effect at
boundary k + 1, so window k + 2 is the first one it moves. That is the transport
delay of two symbols that the Smith predictor models.

The first timing update after TRACK entry uses a proportional gain of exactly
1.0 instead of t_kp, so the whole measured error is removed at one boundary.
In TRACK the timing detector judges the predicted error e_p of that update,
which is the error of the window already placed, so it counts the record after
the first update as good although its own window was not moved yet. With the
default lock count of 2 the timing detector locks on the second record after
the first update. The carrier detector needs two valid carrier errors, and the
error that compares the window before the integer correction with the one after
it is not valid.

LOCKED also waits for guard centering, which must have used a clean delay
profile since TRACK entry and be settled (`Guard centering`_). In the first
windows of TRACK, jcs_eq sends only the pilots of the newest symbol
(`Profile span`_), so the record of window k carries the profile of window
k - 1 alone, and the first one comes with the record of window 2. A single path
settles guard centering on that profile at every guard. After an integer
correction the profile of the landing window is not clean, and the first clean
one comes with the record of window 3.

The table gives the window whose record brings LOCKED on a single path and
the time of LOCKED. It holds for a first window that is early by up to 2047
samples or late by up to Ng samples and for an initial timing error above
terr_thr. A smaller initial error can lock one record earlier. A later first
window needs a shift below -Ng, which the window generator clips, and the rest
is commanded from the next record, one symbol later. The first column states
what the FREQ record of jcs_pilot carries.

===================================== ========= ================ ============== ==============
FREQ record of window 0               ioff      First timing     LOCKED on the  LOCKED at most
                                                update, record   record of
===================================== ========= ================ ============== ==============
ioff_ok and phase_ok                  0         window 1         window 3       9 T + lambda
ioff_ok and phase_ok                  not 0     window 2         window 4       10 T + lambda
ioff_ok only (phase in PHASE)         any       window 3         window 5       11 T + lambda
===================================== ========= ================ ============== ==============

The symbol-by-symbol sequence of the second row, the usual case of use case 3,
is listed in the next table. Times are upper bounds from the first sample.

============== ==============================================================================
Time           Event
============== ==============================================================================
4.5 T          acq.confirmed, fractional offset loaded into ctl.nco_corr, state FREQ
5.0 T          window 0 starts Ng/2 into the guard
6 T            boundary 0
6 T + lambda   record of window 0: integer offset and pattern phase, state TRACK, ioff
               loaded into nco_next
7 T            boundary 1: integer correction lands, window 1 is the landing window,
               ctl.profile_symbols = 1
7 T + lambda   record of window 1: ignored (collected at the old NCO word)
8 T + lambda   record of window 2: first timing update with gain 1.0, carrier error not
               valid, no slope started, profile of window 1 not clean
9 T            boundary 3: window 4 is the first window moved by the correction
9 T + lambda   record of window 3: e_p good, first valid carrier error, first clean
               profile (window 2), guard centering settled
10 T + lambda  record of window 4: e_p good again, second carrier error, every detector
               locked, LOCKED
11 T + lambda  pass of window 5: replaces the pilots of the landing window, no noise
               measured, symbol dropped
12 T + lambda  pass of window 6: first noise measurement, symbol dropped
13 T + lambda  pass of window 7: first symbol put out (flagged)
============== ==============================================================================

Output follows its own rule in jcs_eq (eq.rst, section "Symbol handling"): a
symbol is put out only in LOCKED and when every branch in use has a full pilot
store and a measured noise power. The first measurement is made by the pass
after P passes in TRACK or LOCKED, or after P + 1 when the first of them is the
landing window of an integer correction, and it must start in LOCKED. Its own
symbol is dropped. With P = 4 and the first pass in TRACK at window 1, the
first output symbol is therefore window 6 with ioff 0 and window 7 with an
integer correction, whenever LOCKED comes on the record of window 4 or
earlier. In the second row its packet leaves during window 8, within 14 T of
the first sample.

LOCKED means that the detectors agree, not that the loops have settled. The
first packets after LOCKED are equalized with pilot stores collected while
the Farrow rate, the window drift W(n) and the carrier loop still move, and
their MER is not bounded by the design until those have settled. Their CSI is
provisional as well (eq.rst, section "Noise power"). The requirements bound
only the MER over the 40 symbols after lock of use case 1, which the README
reports.

The table gives the lock times of use case 3 with one-symbol profiles, as
make test measured them on 878be97 (run-top_uc3_<pair>_<trial>), in symbols
from the first sample. Trial 1 of mode 1 guard 1/8 locks after 14.37
symbols, beyond the 12 of the requirement (known_issues.rst).

============== ==========================================
Pair           LOCKED after, trials 0 to 5 (symbols)
============== ==========================================
mode 1, 1/4    9.70 10.03 7.33 10.17 9.47 9.16
mode 1, 1/8    9.57 14.37 7.22 10.45 11.55 10.58
mode 1, 1/16   10.88 9.77 8.44 9.57 9.70 9.93
mode 1, 1/32   9.24 10.04 9.05 10.44 9.81 11.39
mode 2, 1/4    9.32 9.29 7.81 9.80 9.37 11.17
mode 2, 1/8    9.51 9.88 9.73 9.46 9.84 9.87
mode 2, 1/16   9.27 9.28 9.23 9.69 9.23 9.28
mode 2, 1/32   9.31 10.30 7.86 9.76 9.58 9.27
mode 3, 1/4    10.00 9.39 9.41 9.31 9.77 9.18
mode 3, 1/8    9.58 9.13 9.71 9.31 10.22 9.97
mode 3, 1/16   9.77 9.70 9.23 9.86 9.37 9.79
mode 3, 1/32   9.20 9.21 9.41 9.39 9.75 9.23
============== ==========================================

A single path is the only channel that this timeline covers. With a second path the one-symbol profile either places it
(guards 1/32 and 1/16) and guard centering walks r as in `TRACK budget`_, or
cannot place it (guards 1/8 and 1/4), and guard centering waits for the profile
of the whole store, which comes with the record of window 5 (6 after an integer
correction), as before the one-symbol profile existed. The time-outs of FREQ
and PHASE (4 and 5 windows) are only used when the signal is lost or a result
never becomes confident, and a guard change is handled by acq.change in every
state. After a guard change jcs_acq starts the windows of the new pair within
5 symbols (doc/acq.rst), and the second row adds at most 5 T + lambda from the
start of window 0, so a single-path channel is locked again within 11 symbols
of the change, against the 16 of the requirement.

TRACK budget
------------

With an echo, guard centering walks r after the first clean profile. Each
profile moves r by r_k of its distance to the target, at most N/64 samples,
and guard centering is settled once that distance is within terr_thr. The
longest walk is Ng/2 at guard 1/4 (1024 samples in mode 3). With the
acquisition r_k of 0.5, which TRACK uses under every gain_force (`Gain sets
and formats`_), it takes 6 records at the N/64 limit and 7 halvings
down to 2 samples, so 13 records after the first clean profile of the whole
store, which a long echo needs at guards 1/8 and 1/4. The timing detector
judges the predicted error, which contains every move already commanded, so
the settled condition alone holds LOCKED off while r walks. LOCKED therefore
comes at most on the record of window 6 + 13 = 19, or 20 from PHASE, which is
why TRACK may
run 32 windows while the carrier and pattern detectors are locked. A lost
signal unlocks the pattern detector, so it still ends TRACK after 16 windows.
In top_c_quarter_late (r walks to -800 samples after an integer correction)
LOCKED came 23.9 symbols after the first sample, and in top_c_sweep_600 (r to
-300) 18.1 symbols after it (make run-top_c_quarter_late, run-top_c_sweep_600).

Timing controller
=================

All timing quantities are Fs samples with 12 fractional bits (Q.12). The
window start is measured from the half-guard point of the path that the timing
error holds, which is also the reference point of the delay profile (pilot.rst,
sections "Predicted reading" and "Delay-profile scanner"). The set-point lies r
samples before that point, and err.terr is the window start minus the
set-point. ctl.r positive therefore moves the window earlier.

Correction history
------------------

At every boundary m the unit records the shift and step applied there and the
drift that its rate words cause until the next window start. With rho(m) the
value of ctl.rate after boundary m (2^-32 of the nominal Farrow step per LSB),

.. math::

   a(m) = 4096 \cdot \mathrm{shift\_applied}(m) + \mathrm{step\_applied}(m)

   c(m) = a(m) + \mathrm{round}\left(\frac{N_g\,\rho(m) + N\,\rho(m-1)}{2^{20}}\right)

The rounding is half up. a(m) and c(m) are kept for the last two and three
boundaries. They hold the values actually applied, so a shift clipped to -Ng by
the window generator is not carried, and the controller commands the rest again
from the next error.

Proportional term with Smith predictor
--------------------------------------

The delay table gives the model delay D = cfg.delay[{mode, guard}], with 0
read as 1 (reset value 2). For the error of symbol n, received between
boundaries n and n + 1,

.. math::

   e_{abs}(n) = \mathrm{terr}(n) - r(n)

   d(n) = ma + \mathrm{round}\left(\frac{(N + N_g)\,\rho(n)}{2^{20}}\right)

   e_p(n) = \mathrm{sat}_{24}\Bigl(\mathrm{terr}(n) + \sum_{k=0}^{D-2} a(n-k) + D\,d(n)\Bigr)

   u(n) = \mathrm{clip}\bigl(\mathrm{mulr}(-e_p(n), t\_kp, 14) - (r_{new} - r(n)),\ -2048 \cdot 4096,\ 2047 \cdot 4096\bigr)

where r(n) is ctl.r while symbol n was measured and r_new is the guard-centering
offset computed from the same error (`Guard centering`_). d(n) is the drift per
symbol that the Farrow rate does not yet cancel: the average open-loop slope ma
of `Farrow rate`_ as it stands before this symbol's slope is added, plus the
movement of the current rate rho(n) over one symbol period, rounded half up.
The prediction adds it for the D symbols of the delay, so the steps carry the
drift while the rate converges and the window does not lag. In steady state d
is zero. The first update after TRACK entry uses 16384 (1.0) in place of t_kp. The move of the
set-point is commanded in full rather than through t_kp, so the window follows
a moving r without lag. mulr(x, g, s) is
floor((x g + 2^(s-1)) / 2^s), saturated to 32 bits. The command is split into

.. math::

   \mathrm{shift} = \mathrm{floor}((u + 2048) / 4096), \qquad \mathrm{step} = u - 4096\,\mathrm{shift}

so the step lies in -2048 .. 2047. ctl.shift, ctl.step and ctl.cmd_valid are
set when the result is ready and cleared in the cycle after sync.boundary. With
D equal to the plant delay of two symbols and t_kp = 1, a step is removed in
two symbols without overshoot.

Farrow rate
-----------

The open-loop slope of the error is the change of e_abs between consecutive
symbols that the loop's own corrections do not explain,

.. math::

   o(n) = e_{abs}(n) - e_{abs}(n-1) - c(n-D+1)

It is formed only when symbol n - 1 also produced a timing update, and never
from the record of the window after the landing window of an integer correction
(the record whose carrier error is not used, `Synchronization sequence`_).
The error that opens the slope history is the only one that later slopes do
not cancel, so it stays in ma until 16 slopes have passed. In variant D
jcs_pilot weights the branches of that record by a continual-pilot comparison
with the landing window, so a weak branch can enter its timing error at full
weight (0.75 sample off in run-top_d_uc1_agc on e705e99, which left the window 0.2 sample
off for the first 8 symbols after LOCKED). A slope that
differs from the current average ma by more than one sample (4096) is replaced
by ma, so a window step does not disturb the rate, and the result is limited to
+/-2 samples. A slope that differs from ma by more than 8 samples (32768) is a
jump of the error, which a channel step causes (`Jumps of the error`_). The last 16 slopes enter a moving average that is normalized by
the number of entries while it fills,

.. math::

   ma = \mathrm{mulr}(S, \mathrm{round}(2^{15}/\mathrm{count}), 15)

where S is the sum of the stored slopes. The rate moves toward the value that
cancels the average slope,

.. math::

   \rho^{*} = \mathrm{sat}_{24}\Bigl(-\mathrm{mulr}\bigl(2^{9-m}\,ma,\ G(g),\ 15\bigr)\Bigr)

   \rho_{new} = \mathrm{sat}_{24}\bigl(\rho + \mathrm{mulr}(\rho^{*} - \rho,\ t\_kd, 14)\bigr)

with G(g) = round(2^15 / (1 + 2^-(2+g))), that is 26214, 29127, 30840 and 31775
for guards 1/4 to 1/32. The rate update runs whenever the timing is updated and
the history holds at least one slope. Because of the outlier rule, the estimator follows
drifts of up to one sample per symbol, which is 97 ppm in mode 3 guard 1/4 and
more in every other pair.

Guard centering
===============

In TRACK and LOCKED, a record with err.prof_ok moves r toward the center of
the ISI-free region, which runs from the guard start of the last path to the
useful start of the first path. Guard centering is part of the timing update
(`Updates and their timing`_), so a record without one moves no r. With f and
l the smaller and the larger of prof_first and prof_last, in samples from
the reference point after the corrections of `Ambiguous paths at guard 1/4`_,

.. math::

   r^{*} = -2048\,(f + l)

   r_{new} = \mathrm{clip}\Bigl(r + \mathrm{clip}\bigl(\mathrm{mulr}(r^{*} - r,\ r\_k,\ 14),\ -2^{17+m},\ 2^{17+m}\bigr),\ -2048\,N_g,\ 2048\,N_g\Bigr)

so r never leaves +/-Ng/2 samples and a single path drives r to zero. The
reference point is not always a path (the timing error can hold an alias of a
path N / S_p away), so 0 is not taken as a path. Here r
is the newest result of guard centering (`Updates and their timing`_). One
update moves r by at most N/64 samples (2^(17+m) in Q.12), because the error of
the next window reads the move of the set-point before the window follows it,
and that reading must stay well inside the range of +/-N/(2 spacing) samples
(a move of 400 samples at mode 3 guard 1/4 wrapped it). When the result of
a late record lands at the same boundary as the next one, the set-point
moves by up to N/32 samples there (64 in mode 1), inside the range of N/24
at a spacing of 12 but beyond it at spacings above 16. The change r_new - r
is added to the command of the same symbol, so the window
follows through ordinary shifts and steps.

Guard centering is settled unless the last record whose profile it used since
the entry to TRACK had

.. math::

   \left|\mathrm{clip}\bigl(r^{*},\ -2048\,N_g,\ 2048\,N_g\bigr) - r\right| > \mathrm{terr\_thr}

and TRACK passes to LOCKED only after guard centering has used a clean profile
since the entry to TRACK and while it is settled, so a locked window starts
inside the ISI-free region. Entry to TRACK clears both conditions. An r_k of
zero stops guard centering. When the acquisition r_k is zero, TRACK therefore
passes to LOCKED without waiting for guard centering (loop_states, loop_force,
top_static_m3g8). The rule
holds at every guard, because neither the pulse extents of the guard
correlation nor the timing error show an echo that the half-guard window
still clears.

A profile is clean when no window of its store was collected before the
integer correction landed. After a TRACK entry from FREQ with ioff not zero,
jcs_eq has stored the pilots of the landing window, whose carriers are off by
ioff, and the profile of such a store shows an alias at N/12 from the strongest
path. Guard centering then ignores err.prof_ok until the record of the fifth
window after the landing window (its number is sync.symbol at the first
boundary after the entry), or of the second window for a profile of one
symbol. A clean one-symbol profile does not end the wait for the profiles of
the whole store that follow. An entry through PHASE sets no wait, because PHASE itself waits for a
window collected after the landing. No top-level run has entered TRACK through
PHASE.

Guard centering is frozen while the guard-centering hold runs: a profile that
arrives then leaves r, r_new and the settled condition unchanged. The hold is
loaded with 8 at a jump of the error and counts down by one at every boundary.
The record whose error jumped moves no r either. Eight boundaries cover the
pilot store span (P at most 4) and the record by which the profile lags, with
margin. Window shifts alone do not load the hold,
because jcs_eq turns every stored pilot by the movement of A + r since its own
symbol, so a store that spans a shift is consistent. A channel step is not
compensated, and its mixed store shows false paths.

The loop's own moves of r never count as a jump. The error of the window after
a move reads the move of the set-point (the window follows one boundary later),
and e_abs subtracts the same r, so the open-loop slope does not see it. At
spacings up to 16 the set-point moves by less than the range of terr at one
boundary, so the reading does not wrap.

Profile span
------------

ctl.profile_symbols tells jcs_eq how many of the newest symbols' pilots the
grid transfer carries (0 for the whole store), and the path scanner of
jcs_pilot sweeps one period of the resulting profile around the strongest path.
The pilots of one symbol sit on every P-th grid carrier, so their profile repeats
every N/12 samples at a spacing of 12, against N/3 for the whole store. A
carrier-phase difference between the symbols of the store puts aliases of the
strongest path at multiples of N/12 into the profile of the whole store, which
the profile of one symbol cannot have, and it is available with the record
after the first pass in TRACK instead of the record after the fourth.

The value changes only at a boundary, so that the transfer of a symbol and
its scan see the same value. It is 1 after the first three boundaries in TRACK
unless a clean one-symbol profile has shown an ambiguous path since TRACK
entry, and 0 otherwise (LOCKED included). The passes of those three windows
give the profiles of records 2 to 4, which the lock timeline needs. The whole store is
not valid before the fourth pass, so a jcs_eq that sends only whole stores
sends nothing then, and a profile is never scanned with a span that its
transfer did not have. The span of the profile that a record carries is the
value set at the boundary before the one that ended the record's window.

With one symbol the rules of `Ambiguous paths at guard 1/4`_ change. At guard 1/32
(Ng = N/32) no path inside the sweep of +/-N/24 is ambiguous. At guard 1/16 a
path further than N/48 from the reference path (42, 85 and 170 samples) can
lie N/12 (171, 341 and 683 samples) to the other side, and the pulse side
resolves it. At guards 1/8 and 1/4 the guard spans more than one period, so
only a single path can be read: any path further than N/1024 (2, 4 and 8
samples, the lobe of a single path) from the reference path makes the record
unusable whatever the pulse shows. Every clean one-symbol profile with an
ambiguous path also returns the span to 0 from the next boundary, so the walk of
`TRACK budget`_ starts from the first clean profile of the whole store, as it
did before one-symbol profiles were used. An echo within N/1024 of a multiple
of N/12 from the strongest path hides under it at guards 1/8 and 1/4, and
LOCKED can then come with the window at half guard (known_issues.rst).

Ambiguous paths at guard 1/4
----------------------------

The profile comes from every third carrier and repeats every N/3 samples. At
guard 1/4 a path reported at a distance d from the reference path with
abs(d) > N/12 (170, 341 and 682 samples in modes 1 to 3) can also lie at
d - sign(d) N/3 (N/3 rounded to 683, 1365 and 2731), and both positions are
inside the guard (DR-15). At the other guards the second position is outside
the guard, so the report is taken as it is.

The distances of these tests and of `Profile span`_ are prof_first and
prof_last, taken from the reference point, the path that the timing error
holds. Of two paths of nearly equal power that can be either of them.

The side comes from the guard correlation of the confirmed pair, which jcs_acq
reports once per symbol (acq.pulse_valid) as the extents of the correlation
pulse before (acq.pulse_lead) and after (acq.pulse_trail) its peak. The unit
keeps the side of the latest pulse:

- after, when pulse_trail - pulse_lead > Ng/8,
- before, when pulse_lead - pulse_trail > Ng/8,
- none otherwise, and after reset and every return to SEARCH.

With the side after, an ambiguous prof_first becomes prof_first + N/3. With the
side before, an ambiguous prof_last becomes prof_last - N/3. A one-symbol
profile at guard 1/16 moves by N/12 instead (`Profile span`_). With no side, a
record with an ambiguous path is used as if prof_ok were low, so r holds. A
corrected distance is limited to -2048 .. 2047.

Jumps of the error
==================

A jump of the error (a slope more than 8 samples from the average) has three
effects. The command computed from that record carries ctl.timing_jump, which
jcs_acq turns into desc.disc.timing on the window that starts after the
boundary applying the command. The guard-centering hold is loaded. The slope
itself is replaced by the average (the outlier rule), so the Farrow rate is
kept. ctl.timing_jump is valid with ctl.cmd_valid and is cleared with it. The
figure of 8 samples is the same as the shift beyond which jcs_acq flags a
window on its own.

The window whose error jumped and the window after it are already past the
window generator when the jump is seen, so ctl.timing_jump cannot flag them.
For those, every record taken in TRACK or LOCKED ends with a one-cycle pulse on
ctl.error_done, with the record's symbol number on ctl.error_symbol and
ctl.error_jump set when its error jumped. The pulse comes in the cycle after the
results, at most 105 cycles after err.valid, and error_symbol and error_jump
hold until the next pulse. Only the record ignored at the landing of an
integer correction gives no pulse, and a record without a timing update
(stale symbol or terr_ok low) gives error_jump low.

Branch quality
==============

ctl.branch_good tells jcs_acq which branches are usable for synchronization.
It is all ones after reset and after every return to SEARCH. A record that
arrives in TRACK or LOCKED copies err.coherent into it. Records in FREQ and
PHASE leave it unchanged, so the primary branch does not change while the
pattern is still unknown.

ctl.primary names the branch that a unit takes first where it needs one, for
example the grid branch of jcs_eq. At every acq.confirmed and acq.change it
takes acq.peak_branch, the branch with the larger correlation energy at the
confirmed peak. From then on the error records judge it: when a record in TRACK or
LOCKED finds the primary branch incoherent and another branch coherent, and
the record before it did the same, the lowest-numbered coherent branch becomes
primary. A record that does not meet the condition clears the count, and no
coherent branch at all leaves the primary where it is. Strobe activity never
selects it. Reset sets branch 0, and a return to SEARCH keeps the last choice
until the next confirmation.

While the records in TRACK and LOCKED find every branch coherent, ctl.primary
alternates between the primary branch and the other one at every record, so
jcs_eq sends the grid channel of each branch every other symbol and the path
scanner of jcs_pilot covers the paths of both (DR-18). The first such record
selects the other branch, the next one the primary again, and any other record,
a confirmation or acq.change returns ctl.primary to the primary branch. The
choice between the branches described above is not affected.

Carrier loop
============

err.cerr is the continual-pilot phase change since the previous symbol, 2^18
LSB per turn. It is converted to a frequency error in NCO LSB with four
fractional bits and fed to a PI controller in velocity form,

.. math::

   f(n) = \mathrm{mulr}(\mathrm{cerr}(n),\ G(g),\ 11 + m)

   \mathrm{nco}_{new} = \mathrm{nco} + \mathrm{mulr}(f(n),\ c\_ki,\ 18) + \mathrm{mulr}(f(n) - f_{prev},\ c\_kp,\ 18)

modulo 2^32. f_prev is the last f that was used and is zero on entry to TRACK.
A symbol with err.cerr_ok low leaves the NCO and f_prev unchanged. A positive
cerr raises the NCO word.

The first carrier update after the entry to TRACK removes the whole measured
offset when abs(cerr) is within cerr_thr,

.. math::

   \mathrm{nco}_{new} = \mathrm{nco} + \mathrm{mulr}(f(n),\ 16384,\ 18)

and leaves f_prev at zero. The offset that acquisition leaves is then gone
after one boundary rather than after about ten symbols of the tracking set,
during which the pilots that jcs_eq stores lag the carrier phase of the
symbol they equalize. The correction lands at boundary n + 1, so the carrier
errors of symbols n + 1 and n + 2 compare a window taken before it. They leave
the NCO and f_prev unchanged (the carrier lock detector still takes them),
and the PI runs from symbol n + 3. A first error beyond cerr_thr runs the PI
like any other and ends the rule for that entry.

Updates and their timing
========================

A timing update runs for an error in TRACK or LOCKED with err.terr_ok set and
err.symbol equal to sync.symbol of the last boundary. A carrier update needs
err.cerr_ok and the same symbol match. The new ctl.nco_corr, ctl.rate and ctl.r
are held internally and appear in the cycle after the next sync.boundary. The
two exceptions are the load of acq.frac_word, which appears in the cycle after
acq.confirmed, and the clearing on entry to SEARCH.

An error that arrives while the bookkeeping of a boundary is in progress (five
cycles) waits for it. The measured longest time from err.valid to the results
is 104 cycles (make run-loop_guard). If a boundary passes before the results are
ready, the shift and step of that error are dropped, and its rate, r and NCO
results land one boundary later. The next error commands the rest, because
the history holds only applied corrections. Its rate and NCO updates build on
ctl.rate and ctl.nco_corr as they are when read during its calculation, so an
on-time record after a late one replaces the late rate and NCO results
(known_issues.rst).

Guard centering starts from the newest r, which is ctl.r unless the result of
a late record is still waiting for its boundary, so the record after a late one
never undoes its move. e_abs and the set-point move fed into u take r(n), the
value in force while the symbol was measured, and e_p does not depend on r, so
a boundary that passes during the calculation changes none of them.

Gain sets and formats
=====================

Every gain is unsigned Q2.14 (16384 is 1.0). The gain set is selected when an
error is taken. cfg.gain_force = 0 selects the tracking set in LOCKED and the
acquisition set otherwise, 1 forces the acquisition set, 2 the tracking set, and 3 acts as 0.
Guard centering in TRACK takes r_k from the acquisition set whatever
gain_force selects, because the TRACK time-out is sized for the walk of
`TRACK budget`_ at that gain. The tracking r_k is therefore used in LOCKED
only. Every controller is in velocity form and keeps its state (ctl.nco_corr,
ctl.rate, ctl.r, the slope history and f_prev) across a switch, so no actuator
steps when the set changes.

The table gives the format of every gain and state.

==================== ============ ====================================================
Quantity             Bits         Format
==================== ============ ====================================================
t_kp, t_kd, r_k      16 unsigned  Q2.14, per symbol
c_kp, c_ki           16 unsigned  Q2.14, per symbol
terr, r, e_abs, e_p  24 signed    Q11.12 samples
a(m)                 25 signed    Q.12 samples
c(m)                 26 signed    Q.12 samples
slope history o      15 signed    Q2.12 samples per symbol, 16 entries
slope sum S          19 signed    Q.12
ma                   15 signed    Q2.12 samples per symbol
rate                 24 signed    2^-32 of the nominal Farrow step
cerr                 18 signed    2^-18 turn
f                    24 signed    NCO LSB, 4 fractional bits
nco_corr             32 signed    NCO LSB (8 Fs / 2^32)
shift, step          12, 13       samples, 1/4096 sample
==================== ============ ====================================================

Lock detectors
==============

Three detectors evaluate every error taken in TRACK and LOCKED. The table gives
their conditions, with thresholds from cfg.lock.

========= ============ ============================== ================================
Detector  Input valid  Good (counts toward lock)      Bad (counts toward loss)
========= ============ ============================== ================================
timing    see below    abs(terr) <= terr_thr          abs(terr) > 2 terr_thr
carrier   cerr_ok      abs(cerr) <= cerr_thr          abs(cerr) > 2 cerr_thr
pattern   always       energy >= energy_thr           energy < energy_thr - energy_thr/8
========= ============ ============================== ================================

In TRACK the timing detector takes the predicted error e_p of the timing update
(`Proportional term with Smith predictor`_) in place of terr, valid when the
record made a timing update. e_p is the error of the window that the
corrections applied so far have already placed, and it contains the set-point
move of guard centering, so the detector does not wait for a corrected window
to be measured. In LOCKED it takes terr minus the set-point move applied at the
last boundary (the change of ctl.r there), valid with terr_ok, because the
window follows a move of r one boundary after the set-point, and a
guard-centering move must not lose the lock.

An unlocked detector locks after lock_count consecutive good symbols, and a
locked one unlocks after loss_count consecutive bad symbols. A symbol that is
not good (or not bad) resets the count, a symbol with its input not valid leaves
the detector unchanged, and a count of 0 acts as 1. The flags appear on
stat.lock_timing, lock_carrier and lock_pattern. The detectors take a record in
the cycle after its results, and the verdict follows one cycle later: TRACK
passes to LOCKED when all three are locked and guard centering is settled, and
LOCKED returns to SEARCH when one is unlocked.

Reset values
============

The next table lists the reset values that jcs_csr gives the loop fields of
jcs_cfg_t. They meet the targets in the runs listed under `Verification`_.

==================== =========== ==========================================
Field                Reset value Meaning
==================== =========== ==========================================
gain_acq.t_kp        12288       0.75
gain_acq.t_kd        8192        0.5
gain_acq.c_kp        1024        0.0625
gain_acq.c_ki        4096        0.25
gain_acq.r_k         8192        0.5
gain_trk.t_kp        8192        0.5
gain_trk.t_kd        4096        0.25
gain_trk.c_kp        512         0.03125
gain_trk.c_ki        3072        0.1875
gain_trk.r_k         1024        0.0625
delay[0..11]         2           two symbols
lock.terr_thr        8192        2 samples (Q4.12)
lock.cerr_thr        8192        1/32 turn
lock.energy_thr      5120        1.25 (Q4.12)
lock.lock_count      2
lock.loss_count      8
gain_force           0           automatic selection
==================== =========== ==========================================

Reset and soft restart
======================

rst_n clears every register of the unit, and the state is SEARCH with every
output zero. cfg.restart and cfg.enable low act as the entry to SEARCH of
`Synchronization sequence`_, in the same cycle, and keep the configuration. An event in the first
cycle after either is taken normally.

Verification
============

The testbench (dv/unit/loop/tb_loop.sv) replays a scenario written by the
reference (dv/unit/loop/loop_ref.py). The reference implements the equations
of this section bit for bit and runs them in closed loop with a symbol-level
plant. The plant has the transport delay of two symbols, the clip of negative
shifts at -Ng, a sampling drift, the rate words and carrier offsets. The
testbench drives each boundary with the shift and step of the unit's own
command (clipped), compares every output and every pulse count with the
reference after each event, and fails on any difference. The checker
jcs_loop_chk holds the assertions on the state order, command timing,
actuator updates, the jump flag, the hold and the branch quality. Each test runs
as make run-loop_<name>, and all of them run in make test in a few seconds.

The table lists the tests and the figures measured on the reference
trajectory that the RTL reproduces. Settling is counted in windows from the first window
that carries the step.

========== ========================================================== ====================================================
Test       Content                                                    Result
========== ========================================================== ====================================================
states     full sequence, loss, acq.change, the three time-outs,      LOCKED 3 symbols after TRACK entry with a 5-sample
           the long TRACK time-out without a profile, phase_ok before initial error, TRACK left after 32 windows without
           landing, restart, disable, reset in LOCKED                 a profile, every transition as specified
exits      guard change (acq.change) in FREQ, PHASE and TRACK, signal SEARCH at once after each change, after 4, 5 and 16
           loss (no confident result, no pilots) in each, results     windows after each loss, unconfident results
           that are not confident followed by confident ones          retried on the next symbol
timeline   phase with the integer offset, ioff 0, +3 and -2, first    LOCKED on the record of window 5 (ioff 0) or 6 with
           window -150 to +150 samples off, timing error on the       the whole store, window within 0.03
           offset symbol taken or not, mode 3 guard 1/8, -20 ppm,     sample of the set-point 12 windows after, r held
           first profile with record 5, an alias at -682 samples in   while the landing window is in the store, carrier
           it after an integer correction, garbage carrier errors     within 0.01 spacing after 12 windows, windows
           marked valid on the two windows after the correction,      8 to 11 within 0.09 sample with the timing error
           and a timing error 0.75 sample off on the record after     0.75 sample off
           the landing window
jump       channel step of 40 samples while locked with an echo at    one command flagged, r frozen for 8 boundaries,
           +80 and a false path in the profiles of 6 symbols          within 1 sample in 7 symbols, 0% overshoot, lock kept
short      one-symbol profiles at guards 1/32 and 1/16, mode 1,       profile_symbols 1 in the first TRACK windows, LOCKED
           ioff 0, +3 and -2, an alias of the landing window, 10      on the record of window 3 (ioff 0) or 4, alias
           ppm, and a path at -60 samples at guard 1/16 before and    ignored, r held without a side, -54.9 samples
           after the pulse shows a side                               with the side (target -55.5)
quality    err.coherent in TRACK, in FREQ and across a return to      branch_good follows err.coherent in TRACK and LOCKED
           SEARCH, primary branch from coherence                      only, all ones after SEARCH, primary moved after two
                                                                      incoherent records in a row only
waitprof   guard 1/4 with the pulse wider after (echo) and            LOCKED on record 10 in all three, after guard
           symmetric, guard 1/32 with the pulse wider after, first    centering has settled
           profile with record 6
lag        mode 3 guard 1/8, first window 4 samples late, +20 and     RMS error over the 40 symbols after lock 0.030 and
           -20 ppm, noise 0.02 sample RMS, profiles of use case 1     0.033 sample (target 1/16), first symbol after lock
           (whole store from record 5) and of a single path           0.14 and 0.12 sample, single path 0.073 and 0.085
                                                                      (known_issues.rst)
ambiguous  mode 3 guard 1/4, profile path at -1131 with the pulse     r = -799.9, +565.4 and 0 samples (targets -800,
           wider after, wider before and without a side, and the      +565.5, held), r = +512 (clipped at Ng/2) at guard
           same report at guard 1/8                                   1/8, lock kept, no lock without a side
step       40-sample window step in mode 3 guard 1/8, 20 ppm,         within 1 sample in 7 symbols (tracking set) and 4
           noise 0.02 sample RMS, both gain sets and both signs       (acquisition set), 0% overshoot, RMS error 0.012
                                                                      sample, rate 29 LSB from the drift
clip       step of 153.6 samples at mode 2 guard 1/32 and 76.8 at     one clipped shift of -Ng, no overshoot, within 1
           mode 1, t_kp 0.5 and 1.0, and -153.6                       sample in 3 symbols (t_kp 1.0) and 9 (t_kp 0.5)
gain       five gain-set switches while locked at -15 ppm             no actuator change at a switch, lock kept
force      tracking set forced before confirmation, guard 1/4, echo   LOCKED on the record of window 12 (mode 1) and 17
           at +221 samples in mode 1 and +1600 in mode 3, then a      (mode 3), r -109.0 and -798.8 samples (targets
           move of the echo in LOCKED, and an acquisition r_k of      -110.5, -800), first move in LOCKED 0.0625 of the
           zero with an echo at +100 in mode 3 guard 1/8              distance, with r_k zero LOCKED after 2 records
                                                                      with r held, then r -49.7 (target -50)
dropout    acq.dropout in LOCKED, TRACK, FREQ and SEARCH, and         SEARCH in the next cycle, reacquire and ev_unlock
           together with acq.confirmed, then a full acquisition       from LOCKED, reacquire alone from TRACK and FREQ,
                                                                      nothing in SEARCH, the confirmation not taken,
                                                                      carrier kept, LOCKED again
lock       thresholds, hysteresis band, counts, invalid symbols       lock after 2, held between the thresholds, lost
                                                                      after 8
carrier    offsets of 0.3 spacing in mode 1 and -0.25 in mode 3       within 1% in 7 symbols, overshoot 0.3%, residual
           (beyond cerr_thr), 0.01 in mode 2 and -0.008 in mode 3     at most 1 LSB after 30 symbols, the small offsets
           (within it)                                                removed at the first move, 0 LSB after it
guard      echo at +100 samples, then single path, then pre-echo      LOCKED 8 symbols after TRACK entry 1.6 samples from
           at -60 samples                                             the centre, r = -50.0, -0.3 and 29.8 samples
                                                                      (targets -50, 0, 30), lock kept
follow     r walking 44 samples while locked, mode 3 guard 1/8,       RMS window start minus its own set-point 0.011
           20 ppm, noise 0.02 sample RMS                              sample (target 1/16), lock kept
settle     guard centre 3 samples away with the detectors locked,     LOCKED held off one symbol, taken 1.5 samples from
           a centre move in LOCKED, an echo at +120 from TRACK entry  the centre, lock kept in LOCKED, r -59.6 (target -60)
delay      model delay 3, 1, 0 and 2 against the plant delay of 2     settles in 13, 11, 11 and 7 symbols, overshoot
                                                                      0.3%, 25%, 25% and 0%
late       boundary 10 cycles after four errors                       commands dropped, the loop recovers to 0.00 sample
latemove   guard centering toward an echo at +100 samples in TRACK    r kept at -25.000 samples through two late records,
           and +160 in LOCKED, mode 2 guard 1/8, runs of one to three r -79.62 (target -80), window 79.60 samples after
           late records, each run ending with a record that has no    the half-guard point (target 80), lock kept
           profile or no timing error
limits     r driven past +/-Ng/2, a stale error, a drift of 1.27      r held at +/-32 samples, stale error ignored, rate
           samples per symbol, errors of +/-2048 samples              kept at 0, command saturated at 2047 and -2048
========== ========================================================== ====================================================

Closed loop with the down-converter
-----------------------------------

The drift test (dv/unit/loop/tb_drift.sv) closes the timing loop through
jcs_ddc. The testbench generates the ADC samples of two tones (FFT bins -1 and
+2) at a sampling offset, taking the IF carrier from the receiver's own sample
count so that the offset appears as timing drift only. It collects windows of N
Fs samples from jcs_ddc with gaps of Ng plus the applied shift, measures each
window start on the transmitter's timeline from the phase difference of the two
tones, and returns that error to jcs_loop half a window after the boundary with
ioff_ok, phase_ok and terr_ok set and a single-path profile (prof_ok, first and
last path at 0). The expected values come from the scenario,
not from the design. The Farrow rate must equal the sampling offset
(ppm * 2^32 / 10^6) within 2%, the RMS window error over the last 20 symbols
must stay under 1/16 sample, and the window start of each of those symbols must
agree within 0.02 sample with the instant that the latency of doc/ddc.rst gives
(ADC sample 4 P + 55 for Farrow position P). The table gives the results
(guard 1/8, initial error 3 samples, no noise, 48 symbols in mode 1 and 90 in
mode 3).

======================= ====== ======== ============== ============== ============ ============
Make target             Mode   Offset   Mean error     RMS error      Rate against Latency
                                        (last 20)      (last 20)      the offset   residue
======================= ====== ======== ============== ============== ============ ============
run-drift_m1_pos        1      +20 ppm  -0.0000 sample 0.0010 sample  +0.06%       0.0016
run-drift_m1_neg        1      -20 ppm  +0.0003 sample 0.0013 sample  -0.10%       0.0026
run-drift_m3_pos        3      +20 ppm  -0.0004 sample 0.0028 sample  +0.10%       0.0066
run-drift_m3_neg        3      -20 ppm  +0.0003 sample 0.0036 sample  +0.06%       0.0061
======================= ====== ======== ============== ============== ============ ============

Every run locks on the record of window 3. The errors are symmetric in sign and
settle to zero mean, so the loop is of type 2 for the sampling drift with the
Farrow rate absorbing the offset. In mode 3 the first windows after lock are
0.04 to 0.10 sample off while the slope average fills, because the first
correction is made before any slope is known. The asymmetry of the earlier
top-level runs (mean error -1.04 samples at -20 ppm) is not reproduced by
jcs_loop and jcs_ddc together.

The reconfiguration rules of use case 2 that concern the unit are checked as
follows. A gain-set switch changes no actuator and keeps every integrator
(loop_gain, five switches while locked). A soft restart and a disable clear the
loops and return to SEARCH, and an event in the first cycle after either is
taken (loop_states). An IF retune does not reach the unit, and jcs_ddc keeps the
NCO phase and the loop's correction across it (ddc_nco in doc/ddc.rst).

Tests not run at unit level are the effect of the loops on the real pilot
measurements (use cases 1 to 4 at the top level) and a late error combined with
a clipped shift.
