=============
Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. Each worked concrete cases through the plan (ordinary operation,
limits and mode changes, and budgets) and reported only faults it could show
with a failing case. The plan was fixed as the table states. The last column
names the make target that covers each finding and its outcome in the run
recorded in the README. A target written as outside CI was not run for this
release unless the known-issues list says otherwise.

The table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Guard 1/4 with the window exactly at the set-point: the raw difference
       between adjacent pilots is -3 pi, which wraps to +-pi, so averaging
       before adding the reference reads about +-N/(2 spacing) with a random
       sign. At guard 1/16 and 5 dB SNR, 3% of pairs wrap and bias mode 3 by
       about 20 samples.
     - high
     - The reference angle is added to each difference before the wrap, and the
       wrapped terms are averaged.
     - pilot_s_setpoint and pilot_d_setpoint (all twelve pairs, pass),
       pilot_s_pullin and pilot_d_pullin (+-90% of the range at every guard,
       pass), top_range_pos and top_range_neg (steps of +-153.6 samples in mode 2
       guard 1/32, pass), top_uc3 (use case 3 at every guard, no pair wrong,
       lock time missed, see the known-issues list).
   * - DR-2
     - After reset, firmware commits a distant IF word. Commits land only at a
       window end, and no window runs until acquisition confirms a pair, which
       it never does at the reset IF. The block hangs.
     - high
     - A commit lands at once when no window is being collected.
     - csr_commit (landing at once while not collecting, and in the first
       cycle after reset and soft restart, pass), top_dr2 (reset, a distant IF
       word committed, the right word committed, lock, pass).
   * - DR-3
     - Variant D, the primary branch's strobe stops mid-window. The old rule
       blamed the healthy branch, the window counter stopped with the master's
       strobe, and the symbol was output with missing samples and no flag.
     - high
     - Each branch is judged against its own cadence, the timeline advances on
       the branches in use, and the symbol in progress is output from the
       survivor with the discontinuity flag.
     - ddc_monitor and acq_branch_loss (each branch lost, pass);
       top_d_branch_drop (second branch stops mid-window in variant D, the
       symbol in progress is flagged, pass).
   * - DR-4
     - An echo at 90% of the guard moves the guard-centering offset r. The
       rotator removed r as well as A(n), which already contains the shifts
       that carry out r, so the pilot store went stale at the band edges and
       the carrier loop saw false steps.
     - high
     - The rotator removed Ng/2 + A(n) only. This fix was replaced by that of
       DR-13.
     - top_echo_m1g32 (mode 1 guard 1/32, echo at 90% of the guard, no locked
       window outside the ISI-free region, MER within 0.5 dB of the model,
       pass) and top_c_sweep_300, top_c_sweep_600 and top_c_sweep_900 (mode 3
       echo sweep, pass).
   * - DR-5
     - Mode 2 guard 1/32, error -153.6 samples: the shift is clipped to
       -Ng = -128, the remainder was carried, and the loop commanded it again,
       moving the window 25 samples too far.
     - medium
     - The clipped part is not carried, and the loop commands it again from
       the next error.
     - acq_shift (clip at -Ng, not carried, pass) and loop_clip (mode 2 at
       153.6 samples and mode 1 at 76.8 samples, no overshoot, pass),
       top_range_neg (-153.6 samples in mode 2 guard 1/32, within one sample
       after 10 symbols, pass), top_c_step_m1_pos and top_c_step_m1_neg
       (+-76.8 samples in mode 1 guard 1/32, pass).
   * - DR-6
     - Equal weights on the wrapped differences telescope to the two edge
       pilots, so a -6 dB echo at 300 samples leaves the loop about 0.15
       samples off, against the 1/16 target.
     - medium
     - Least-squares slope weights that fall to zero at both ends, normalized
       by the actual count of differences.
     - pilot_s_echo and pilot_d_echo (-6 dB echo from 16 to 1000 samples in
       mode 3, error at most 0.018 samples, pass), top_c_sweep_300,
       top_c_sweep_600 and top_c_sweep_900 (mode 3, -6 dB echo, RMS timing
       error and MER against the model, pass), top_uc1_pos and top_uc1_neg
       (0.0101 and 0.0087 samples RMS, pass).
   * - DR-7
     - A Farrow repeat delivers two samples 24 cycles apart. A correlator
       scheduled for 48 cycles per sample misses an update, and the recursive
       running sums keep the error for good.
     - medium
     - The correlator finishes each sample within 24 cycles, and an assertion
       checks that no sample arrives while the previous one's accesses are
       pending.
     - acq_cadence (48, 24 and 72 cycles, pass), acq_ppm (acquisition and a
       guard change at +20 and at -20 ppm, pass), acq_spacing_assert (samples
       20 cycles apart fire the assertion, pass).
   * - DR-8
     - Continual-pilot tables: shadow writes into a live table corrupt symbols
       still in flight, and a carrier error formed across a table change
       compares different carriers and kicks the NCO.
     - medium
     - Three rotating banks, each holding all three modes' tables, and the
       carrier loop holds across a bank change or a discontinuity.
     - csr_tables (bank rotation and refresh, pass), pilot_s_rotator (carrier
       error withheld across a bank change and a discontinuity, pass), top_uc2
       and top_d_uc2 (pilot-table reloads, gain switches, IF retunes and branch
       enables under random backpressure, pass).
   * - DR-9
     - The acceptance runs were planned as shortened tests, but a shortened
       use case 3 cannot show 95%. The full runs total about 255 million
       cycles.
     - medium
     - The acceptance runs are run in full as parallel fixed-seed jobs.
     - make test runs use cases 1, 3 and 4 in full, one process per trial
       (top_uc1_pos and top_uc1_neg pass; the 72 top_uc3 trials and top_uc4
       are known failures).
   * - DR-10
     - Pilot shift 2 in mode 3 needs 2809 grid entries, more than the
       2048-word store and the 2048-point profile transform. Shift 1 needs more
       store accesses than a single port gives.
     - low
     - The sequencer refuses a shift below 3.
     - csr_commit (shift 2 refused with the error status and the interrupt,
       pass), top_refuse (six refused configurations at the top level with
       COMMIT_ERROR, the counter and the interrupt, pass).

One finding was not taken. A budget reviewer read the corner case "90% of
+-1/(2 dfSP), for example 170.62 samples either way in mode 2" as a test at
+-170.62 samples, which is 0.05 samples from the estimator's wrap and cannot be
resolved. The requirement asks for 90% of the range, and 170.62 is the range
itself in mode 2 in the reference study, so the test runs at +-153.6 samples.

Second review
=============

A later reading of the plan against the requirements found five more cases,
which the table lists. The plan was fixed as the table states, and the fix of
DR-13 replaces that of DR-4.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - Firmware loads one set of 13 segment seeds. The sign sequence runs
       across the band, so its state at a segment start differs by mode, and a
       mode 1 signal decoded with mode 3 seeds has the right signs only in
       segment 0. Half the pilot differences are off by pi and the block never
       locks. Tests with one seed set for every mode pass.
     - high
     - 13 seeds for each mode, 39 in all, selected by the mode of the
       symbol's descriptor.
     - pilot_s_seeds and pilot_d_seeds (three different seed sets loaded,
       signs right in every segment of every mode), top_c_seeds_m1 and
       top_c_seeds_m2 (blind acquisition of modes 1 and 2 with all three sets
       loaded), top_uc3 (different sets per mode). All pass.
   * - DR-12
     - FREQ, PHASE and TRACK had only a success exit. A guard change, a false
       confirmation or a wrong integer offset during acquisition held the
       block there until firmware restarted it.
     - high
     - Each of these states leaves for SEARCH on a symbol time-out and when
       jcs_acq confirms another pair.
     - loop_exits (time-out and another pair in each of FREQ, PHASE and
       TRACK), top_c_events_jump_freq, top_c_events_jump_track,
       top_c_events_loss_freq and top_c_events_loss_track (guard change and
       signal loss timed to the state, relock within 16 symbols), all pass.
       PHASE is not
       reached at the top level, because the pattern phase is decided in the
       integer-offset symbol.
   * - DR-13
     - Mode 2, window 153.6 samples off. Once the loop has moved the window
       onto the symbol, a rotator that removes A(n) leaves a 153.6-sample ramp
       on every later symbol, and linear interpolation loses about 2 dB of MER
       while the timing error reads zero. Sampling drift absorbed by phase
       steps grows the same ramp.
     - high
     - The rotator removes Ng/2 + r only. A(n) + r is carried in the
       descriptor and used only between symbols, to turn stored pilots and the
       continual-pilot comparison by the movement since their symbol.
     - pilot_s_rotator, pilot_d_rotator, eq_rotate and eq_drift (unit, pass),
       top_c_pullin_pos and top_c_pullin_neg (MER within 1.5 dB of the perfect
       receiver after the +-153.6-sample pull-in), top_c_drift (500 symbols at
       +20 ppm) pass. top_c_drift_steps (drift left to phase steps, turned
       by A + r + W) passes with 22.92 dB against 23.22 dB of the perfect
       receiver.
   * - DR-14
     - Variant D locked in mode 3 with antenna B disconnected while its ADC
       strobes. Its random pilot phases give a timing estimate with about 10
       samples RMS of noise, and a plain mean of the branches passes half of
       it to the loop.
     - high
     - Each branch's estimates are weighted by its pilot coherence, with zero
       weight below a threshold. An incoherent branch is left out of the
       combination, and the primary branch is chosen by quality as well as by
       its strobes.
     - pilot_d_coherence, loop_quality, acq_branch_quality and eq_incoherent
       (unit) and top_d_uc1_noise (branch B at noise only) pass. top_d_uc1_low
       and top_d_uc1_agc (branch B 20 dB below A) are known failures.
   * - DR-15
     - Guard 1/4 in mode 3. The delay profile from every third carrier repeats
       every 2731 samples, so an echo 1600 samples after the strongest path
       looks like one 1131 samples before it. The two need window ranges that
       do not overlap.
     - medium
     - The side of an ambiguous path is taken from the extent of the guard
       correlation pulse before and after its peak, before r moves.
     - acq_pulse_side and loop_ambiguous (unit), top_c_quarter_late and
       top_c_quarter_early (both channels, no locked window outside the
       ISI-free region), all pass.
   * - DR-16
     - A lock rule read from the width of the guard-correlation pulse. Mode 1,
       guard 1/32, echo at -10 dB and 57.6 samples (90% of the guard): the
       pulse widens by about 3 samples, less than its noise at 5 dB, so LOCKED
       comes with the window near 32 samples, outside the ISI-free region
       [57.6, 64].
     - high
     - LOCKED waits at every guard for a delay profile that has settled guard
       centering. In the first windows of TRACK the profile is to come from
       the newest symbol's pilots alone (ctl.profile_symbols = 1), the first
       one with the record of window 2. At guards 1/8 and 1/4 such a profile is
       used only when it shows a single path, and any other path sends guard
       centering to the whole store. The timing lock detector of TRACK judges
       the Smith-predicted error (loop.rst, section Acquisition timeline).
     - top_echo_m1g32_weak (this channel at 5 dB, ISI-free from the first
       locked symbol), top_echo_m1g32 (-6 dB echo at 57.6 samples), loop_short, loop_waitprof and loop_timeline (unit), use
       case 3 (top_uc3, known issue).
   * - DR-17
     - An early LOCKED with a pilot store not yet full: output starts with
       part of the grid never observed and, in variant D, no noise power
       measured. Two symbols near 0 dB among the 40 measured pull use case 1
       to about 13 dB.
     - high
     - jcs_eq puts a symbol out only in LOCKED and when every branch in use has
       a full store and a measured noise power (P + 1 passes in TRACK or
       LOCKED, P + 2 from the landing window of an integer correction), with
       the same gate when a branch rejoins. The first output
       symbol is flagged. loop.rst gives the timeline to LOCKED and to the
       first output symbol.
     - eq_unlocked and eq_rejoin_step (unit), top_uc1_pos and top_uc1_neg
       (counted from the first output symbol).
   * - DR-18
     - Variant D, mode 1 guard 1/32, an echo at 57.6 samples (90% of the guard)
       at -25 dB on the primary branch and -3 dB on the other. Guard centering
       from the primary branch's profile alone places the shared window near
       32 samples, 25 samples before the ISI-free region of the other branch,
       whose ISI then enters every combined carrier.
     - high
     - The grid branch alternates between coherent branches and the path
       scanner reports the union of the last profile of each branch, moved
       by the window movement between them (pilot.rst, section "Paths of two
       branches", loop.rst, section "Branch quality").
     - top_d_dr18 (this channel, the checker's ISI-free region taken over the
       significant paths of both branches) passes. Every locked window
       starts 2.08 to 2.67 samples inside the 6.4-sample region.
   * - DR-19
     - Time sharing sized at exactly 48 cycles per sample falls one sample
       behind at every extra sample of +20 ppm (about every 5.4 symbols in
       mode 3) and at every Farrow repeat, and a carrier path shared at the
       stream's average rate cannot finish a symbol before the next boundary
       in variant D.
     - medium
     - A unit on the sample path finishes each sample within 24 cycles (12 per
       branch sample in D) or holds a FIFO and averages at most 47 (23), and
       the carrier work fits the cycle budget of the FFT datasheet.
     - top_uc1_pos and top_d_uc1_pos (+20 ppm) and top_cross_s_repeat (a
       Farrow repeat aimed at a pending commit, fs strobes 24 cycles apart)
       run with the bound checkers' schedule and FIFO overflow assertions on;
       fft_d_b2b requires every result before the next window ends. Outcomes
       in the README's run.
   * - DR-20
     - Moving the full use-case runs out of CI undoes DR-9: a short use case 3
       of 12 trials passes at a true rate of 85% one time in seven, so a
       regression lands unseen.
     - medium
     - make test keeps every use-case figure at full size in variant S and
       the combining figures of variant D. Only sweeps, corners and repeated
       runs move to make acceptance, and runs that measure after LOCKED end a
       few windows after their measurement instead of at the end of the file.
     - make test reports the four use-case figures (top_uc1_pos, top_uc1_neg,
       top_uc2, top_uc3, top_uc4). The CI wall time on two jobs is stated in
       the README. The one measurement, on two shared cores, had not finished
       make test after 77 minutes (known-issues list).

Review of the later changes
===========================

Four later changes were reviewed in the same way before their RTL was merged:
the loss of every branch in use, the guard-centering gain under a forced gain
set, the reference path of the delay profile and the frequency interpolation
of the channel estimate. The reviewer read the requirements, the plan and the
specification, not the RTL, and worked the cases in a floating-point model of
the stated rules. The table lists the findings. Those without a fix are in the
known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - A 12-tap interpolator centred on the reference path, with guard
       centering placing the paths about delay -r. Mode 1, guard 1/4, a -6 dB
       path 452 samples early and r near +226 samples: estimate error -4.0 dB,
       worse than the linear interpolation it replaces (-6.4 dB).
     - high
     - The grid values are turned so that delay -r falls on the centre of the
       passband, and the estimate is turned back (eq.rst, section "Channel
       estimate").
     - eq_delay_spread and eq_delay_spread_d (make test), top_early_echo
       (make test, known-issues list).
   * - DR-22
     - The phase-slope timing error holds the stronger of two paths once they
       are about 0.3 dB apart. A reference from every point within 3 dB of the
       strongest puts the window 65 samples outside the ISI-free region at
       mode 1 guard 1/8 with paths 200 samples and 0.3 dB apart.
     - high
     - Only lobes within 0.28 dB of the strongest lobe weigh in the reference
       (pilot.rst, section "Delay-profile scanner"). Paths closer in power than
       that stay open.
     - pilot_s_profile (paths 60 samples apart at 0.1, 0.2 and 0.5 dB),
       top_equal_paths_13 and top_equal_paths_47 (make test).
   * - DR-23
     - Two paths of exactly equal power: the pilot differences across a
       channel null read +pi or -pi with a sign set by noise, and the timing
       error spreads by 2.4 to 5.2 samples per record. Jumps refreeze guard
       centering and the window drift takes false drift.
     - high
     - None. A mask of the differences beside weak pilots was tried and
       withdrawn, because it pulls the error towards the weaker of two paths
       within about 2 dB (up to 25 samples in mode 3).
     - top_equal_paths_13 and top_equal_paths_47 (make test).
   * - DR-24
     - The ambiguity tests of guard centering measure from the reference
       point. A folded path within 0.28 dB of the strongest pulls the
       reference towards itself and can escape them (guard 1/16, a -0.1 dB
       path folded from +110 samples).
     - medium
     - None. loop.rst states what the tests measure from.
     - Not covered.
   * - DR-25
     - The least-squares interpolator is defined for a pilot shift of 3 only.
     - medium
     - Other shifts keep the linear interpolation (eq.rst).
     - eq_pitch15 (make test).
   * - DR-26
     - A path below the significance threshold (-13 dB, 452 samples early at
       guard 1/4) is outside both guard centering and the passband. The
       estimate error is -10.2 dB while CSI claims about 28 dB.
     - medium
     - None.
     - Not covered.
   * - DR-27
     - The band-edge windows have a noise gain of up to 2.9 and a gain of up
       to 5.2.
     - low
     - None. The interpolator keeps two guard bits.
     - eq_delay_spread (make test).
   * - DR-28
     - An acquisition r_k of zero with the tracking r_k at reset: LOCKED comes
       without guard centering, and the tracking r_k then walks the window
       into the ISI-free region while symbols are put out.
     - medium
     - None. Firmware that stops guard centering sets both r_k to zero.
     - loop_force (make test, r_k of zero case).
   * - DR-29
     - A pause of the strobes shorter than BRANCH_LOSS stops the timeline, so
       later windows slip by the missed samples with no flag.
     - medium
     - While every branch in use pauses, the timeline runs on the repeated
       samples of the down-converter (acq.rst).
     - acq_pause and acq_pause_d (make test).
   * - DR-30
     - The window open at the end of a run is aborted without a count.
     - medium
     - A cut window is counted in CNT_WINDOWS and CNT_DROP_FLUSH.
     - acq_dropout, top_loss_mid and top_d_loss_mid (make test).
   * - DR-31
     - With BRANCH_LOSS of 0 or 1 a loss can fall between the last sample of a
       window and its boundary.
     - low
     - A window whose samples are complete gets its boundary.
     - acq_dropout_edge and acq_dropout_edge_d (make test).
   * - DR-32
     - A commit that disables the only branch counts a lost lock and drops the
       symbol of the window that ended at that boundary.
     - low
     - Kept and stated in loop.rst. CTRL.enable stops the block without these
       events.
     - acq_dropout (make test).
   * - DR-33
     - The kept profiles of the scanner survive the end of a run, and a soft
       restart can meet acq.dropout in one cycle.
     - low
     - The restart wins and raises no lock loss (loop.rst). The kept profiles
       are not cleared.
     - loop_dropout (make test).
   * - DR-34
     - In modes 2 and 3 a path's lobe spans about one profile point, so the
       reference of two equal paths moves between them as the window moves by
       a fraction of a sample.
     - high
     - None.
     - Not covered.
   * - DR-35
     - Variant D: a reacquisition between the last samples of the two
       branches reads out the finished half of the window without counting a
       window.
     - low
     - None.
     - Not covered.

Review of the noise and restart mends
=====================================

The mends of the noise measurement after an integer carrier correction and
across a channel step inside a window, and the count of windows in flight at
a soft restart, were reviewed in the same way before they were merged. The
reviewer read the RTL, the model and the documents, worked the cases by hand
and ran probes on the unit and top-level testbenches. The table lists the
findings other than wording. Those without a fix are in the known-issues
list.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-36
     - The new flags of the landing window (freq_nco, nco_moved) had no
       reset.
     - low
     - Reset with the other pass flags, and by cfg.restart.
     - eq_landing and eq_landing_d (make test).
   * - DR-37
     - Two channel steps within P + 1 windows of each other make P + 2
       outliers of like size in a row, and the last is loaded as a rise of
       the noise.
     - medium
     - None.
     - Not covered (unit probe only).
   * - DR-38
     - A real rise of the noise is loaded one pass later than before, at the
       (P + 2)-th measuring pass.
     - low
     - Stated in eq.rst, section "Noise power".
     - eq_channel_step (make test).
   * - DR-39
     - Only a timing transient of one pass after a step starts a new row of
       outliers. A transient over several symbols lowers the CSI by up to
       about 9 dB for a few packets.
     - medium
     - None.
     - Not covered (unit probe only).
   * - DR-40
     - The restart tests did not check that a window was in flight at the
       write, so a change of latency would leave them passing without the
       case.
     - medium
     - The tests fail when stat.ev_pass comes between the boundary and the
       write, and require CNT_DROP_FLUSH to rise by one.
     - top_restart_flight and top_d_restart_flight (make test).
   * - DR-41
     - A window that jcs_fft refuses at an overrun makes no pass and stays in
       the count of windows in flight until the next soft restart.
     - low
     - Stated in registers.rst. Overruns do not occur under the schedule of
       fft.rst.
     - Not covered.
   * - DR-42
     - Variant D: the pass of the uncounted window of DR-35 meets the count
       of windows in flight, which holds at zero for it but falls one short
       when a counted window is in flight.
     - low
     - None.
     - Not covered.

Magnitude-weighted timing error and flattened offset search
===========================================================

Two changes of jcs_pilot were planned together: a timing error from the
angle of the summed products of adjacent scattered pilots with the circular
power centroid of the delay profile as reference point, and an integer
offset search that also decides on flattened scores. The plan was reviewed
with floating-point runs of the model before its RTL was merged. The first
change was withdrawn on DR-43 to DR-46, and only the offset search was built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-43
     - Use case 1 (mode 3, guard 1/8, -6 dB echo at 90 samples, 25 dB): the
       magnitude-weighted reading spreads 0.085 to 0.097 samples per symbol
       against 0.0014 for the least-squares fit, because the weights break
       the cancellation of the pilot noise between neighbouring differences.
       The window drift W(n) takes the spread as drift, and the model gave
       13.4 and 14.9 dB MER against 20.5 dB and 0.10 samples RMS timing.
     - high
     - Change withdrawn. The least-squares fit stays.
     - Model runs of use case 1 (not in the repository).
   * - DR-44
     - The reference point aliases with period N / S_p (170.67 samples in
       mode 1). Two paths of equal power 100 to 128 samples apart at guard
       1/16 put the centre of the ISI-free region 85 samples from the
       reference, beyond the clip of r at Ng / 2.
     - high
     - Change withdrawn.
     - Floating-point computation of the loop rules (not in the
       repository).
   * - DR-45
     - The ambiguity test of guard 1/4 and the pulse side refer to the
       strongest path, but the distances would be measured from a point that
       lies on either side of it (two near-equal paths 180 samples apart).
     - high
     - Change withdrawn.
     - Floating-point computation of the loop rules (not in the
       repository).
   * - DR-46
     - Paths 80 to 91 samples apart within 1 dB in mode 1 leave the summed
       products near zero, and the reading spreads by up to 48 samples RMS.
     - high
     - Change withdrawn.
     - Floating-point study (not in the repository).
   * - DR-47
     - Noise alone passes the 9/8 margin of the flattened score more often
       than that of the plain score (8 against 3 of 400 mode 1 symbols with
       48 entries), and an accepted wrong offset ends at the TRACK time-out
       instead of the FREQ time-out.
     - low
     - Listed. No noise-only unit record is accepted.
     - pilot_s_ioff, pilot_d_ioff (noise-only records).
   * - DR-48
     - Two nearly equal paths about 200 samples apart ripple with a period of
       about 10 carriers, which the second difference over three carriers
       does not flatten. The search still missed 1 and 2 of 60 attempts in
       the reference.
     - medium
     - Listed in pilot.rst and known_issues.rst.
     - pilot_s_ioff_ripple, pilot_d_ioff_ripple.

Bridged weak pilots and nearest strong lobe
===========================================

A second pair of changes of jcs_pilot was planned for two paths of equal or
nearly equal power. The timing error would bridge every scattered pilot
below 5/16 of the largest pilot within 8 pilots on either side, taking the
wrapped difference across the gap whole with the least-squares weights kept.
The reference point of the delay profile would be the lobe within 3 dB of
the strongest that lies nearest profile point 0, the set-point. Both were
built in the model and the scanner part in a branch of the RTL, and the
model was run on the top-level scenarios before any RTL was merged. The
model reached 24.2 to 25.1 dB away from the nulls on top_equal_table_8, _23
and _39 (perfect receiver 25.5 to 25.7 dB, built rules -8.5 to 16.0 dB) and
29.1 dB on top_d_equal_table_23 (perfect 29.9 dB), but the changes were not
merged on DR-49 to DR-51.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-49
     - A path 0.9 dB weaker 27 samples after the first (top_ioff_echo_695)
       lies between the two fixed points of the bridged reading. In TRACK it
       read 1 to 7 samples off, the Farrow slope average took it, and the
       locked window crept by about 0.4 samples per symbol. The model's MER
       away from the nulls fell from 25.5 to 17.4 dB (perfect 25.8 dB).
     - high
     - Not merged.
     - Model run of top_ioff_echo_695 (not in the repository).
   * - DR-50
     - A bridged difference across a gap of g pilots wraps beyond about
       N / (2 S_p g) samples. Use case 3 trial m3g0_0 (5 dB) entered TRACK
       172 samples early and read -158, and the remaining error mixed the
       pilot store and guard centering. The model's MER fell from 0.35 to
       -9.0 dB (perfect 0.2 dB).
     - high
     - Not merged.
     - Model run of use case 3 (not in the repository).
   * - DR-51
     - With both rules top_near_table_160, _190 and top_ioff_near_494 still
       never lock in the model, so the reference rule alone does not mend
       them.
     - high
     - Not merged.
     - Model runs (not in the repository).

Folded and summed pilot differences
===================================

Two more readings of the phase slope were computed in floating point, in two
independent implementations, before any model or RTL change. Each case ran
48 symbols of mode 1 at 30 dB unless given, with the least-squares weights
of pilot.rst, over several noise seeds. The first reading folds every
wrapped difference beyond a limit back by pi, which at a limit of pi/2 is
the slope of the squared pilots, so the pi steps at the nulls of two equal
paths vanish. The second is the angle of the summed products of adjacent
pilots, the power-weighted slope. Neither was built, on DR-52.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-52
     - The least-squares reading passes from one path to the other as the
       power ratio of two paths crosses one, 90% of the way within +-0.3 dB
       at 30 dB (+-0.1 dB at 40 dB), and inside that band it spreads by 1.3
       to 4.5 samples on equal paths 5 to 39 samples apart. The full fold
       spreads by 0.005 to 0.31 samples there, but reads paths 0.3 to 0.9
       dB apart and 10 to 27 samples apart 3 to 13 samples off the stronger
       path (about 0.45 of their distance) with a spread of 0.4 to 1.6
       samples, and a single path at 5 dB with a spread of up to 0.41
       samples against 0.023. Folds beyond 2 pi/3 and 3 pi/4 spread by 0.09
       to 0.90 samples on equal paths and read paths 0.3 dB apart 3 to 12
       samples off, and a fold beyond 7 pi/8 spreads by 0.8 to 1.25 samples.
       The summed products read 17.0 to 17.2 samples off the stronger path
       on the use case 1 channel (mode 3, a -6 dB path at 90 samples, 25 dB)
       with a spread of 0.08 to 0.11 samples against 0.001, and read two
       near-equal paths 160 to 224 samples apart in mode 1 at the edge of
       the range, 85 samples from either path.
     - high
     - Neither reading was built. The fit of the next section keeps the
       least-squares weights and removes the spread by other means.
     - Floating-point computations (not in the repository).

Bridged pilots, forced winding and the held reference point
===========================================================

The timing error of pilot.rst (sections "Weak pilots", "Winding at deep fades"
and "Predicted reading"), the reference point of the delay profile at the
point that the timing error holds, the mean of four drift changes at deep
fades and guard centering without the point 0 were built after the rules
were run in the floating-point model of the closed loop on every top-level
scenario and the 72 trials of use case 3. The findings of that review, each
with the run that showed it, are listed here. Runs marked "model" used the
model with the acquisition of the design (the model's own pulse centre lands
700 samples early on the paths 160 to 224 samples apart).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-53
     - Bridged and forced, the fit holds the path nearest its look reference.
       A guard-centering move of r puts the reference of the next record up
       to N/64 off while the window has not followed, between two equal
       paths 39 samples apart, and the reading changed path every record
       (model, top_equal_table_39: a two-record oscillation of 23 samples,
       no LOCKED).
     - high
     - The look reference is the reading predicted from the previous record
       and the movement of A + r + W since (pilot.rst, "Predicted reading").
     - top_equal_table_39, top_equal_paths_13
   * - DR-54
     - Forced winding at 5 dB without multipath turns the noise outliers of
       single pilots, which come in pairs of opposite sign, and two use case
       3 trials (m2g0_2, m3g2_0) never locked in the model.
     - high
     - Forcing only at deep fades, a spread of the pilot magnitudes of at
       least 19/16 in power (1.21 to 1.39 on the path tests, 1.07 to 1.11 in
       use case 3, 1.10 on use case 1).
     - top_uc3
   * - DR-55
     - The bridged reading of equal paths 8 samples apart changes with the
       scattered-pilot pattern by about 0.05 sample. W(n), which took the
       last change, turned the stored pilots by it, and the model stayed 2.4
       dB below the perfect receiver away from the nulls. The mean of four
       changes everywhere cost 4 to 9 dB of MER on the clean pair runs, whose
       drift changes fast while the Farrow rate settles.
     - medium
     - The mean of the last four accepted changes at deep fades only.
     - top_equal_table_8, top_pair_m1g0 to top_pair_m3g3
   * - DR-56
     - With paths 160 to 224 samples apart the timing error holds an alias of
       one path N / S_p (170.67 samples) away, while the centroid reference
       of the profile sat on a path. Guard centering then placed the window
       one alias period off (model, top_near_table_224: 168 samples before
       the ISI-free region).
     - high
     - The reference point of the profile is the point that the timing error
       of the profile's symbol holds, and guard centering no longer takes 0
       as a path.
     - top_near_table_160, top_near_table_190, top_near_table_224,
       top_ioff_near_494
   * - DR-57
     - A first record in TRACK without a magnitude reference was read without
       bridging, 1.6 samples off the next one. That first slope entered the
       Farrow average whole, every later slope differed from it by more than
       a sample and was replaced by it, and the rate went 700 ppm off (model,
       top_d_equal_table_23, which ran the timing error only in TRACK).
     - high
     - The magnitude reference and the winding follow every symbol, as
       jcs_pilot forms a record from every symbol. The rule that keeps the
       first slope in the average is unchanged and listed.
     - top_d_equal_table_23
   * - DR-58
     - Two paths 175 samples apart in mode 1 lie 4.3 samples apart at the
       pilot spacing, and every pattern sees them at another relative phase.
       The model's reading moved by 5 to 10 samples from record to record in
       LOCKED on one branch alone (a -0.1 dB and a +0.2 dB later path).
     - high
     - Not mended. Listed in known_issues.rst.
     - top_d_near_table_175
   * - DR-59
     - With the predicted reading on every channel, the look reference moves
       with every record, and its rounding to the angle LSB moved the
       readings of a clean channel by up to 0.001 sample. top_clean_m2 fell
       from 55.37 to 55.18 dB against the model's 56.27 dB (limit 1 dB).
     - low
     - The prediction follows only a record with deep fades. Elsewhere the
       fit holds the strongest path wherever its reference lies.
     - top_clean_m2, top_pair_m1g0 to top_pair_m3g3

