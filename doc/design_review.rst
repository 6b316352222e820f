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
       guard 1/32, pass). Use case 3 at guards 1/4 and 1/16 (top-uc3, outside
       CI) locks late, see the known-issues list.
   * - DR-2
     - After reset, firmware commits a distant IF word. Commits land only at a
       window end, and no window runs until acquisition confirms a pair, which
       it never does at the reset IF. The block hangs.
     - high
     - A commit lands at once when no window is being collected.
     - csr_commit (landing at once while not collecting, and in the first
       cycle after reset and soft restart, pass). The top-level run from a
       distant IF to lock is not written yet.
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
     - The rotator removes Ng/2 + A(n) only, and r appears only in the
       reference angle.
     - pilot_s_rotator and pilot_d_rotator (ramp with a guard-centering offset,
       pass); top_echo_m1g32 (mode 1 guard 1/32, echo at 90% of the guard, no
       locked window outside the ISI-free region, MER within 0.5 dB of the
       model, pass). The echo sweep in mode 3 at the top level is not written
       yet.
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
       after 10 symbols, pass). The step in mode 1 at the top level is not
       written yet.
   * - DR-6
     - Equal weights on the wrapped differences telescope to the two edge
       pilots, so a -6 dB echo at 300 samples leaves the loop about 0.15
       samples off, against the 1/16 target.
     - medium
     - Least-squares slope weights that fall to zero at both ends, normalized
       by the actual count of differences.
     - pilot_s_echo and pilot_d_echo (-6 dB echo from 16 to 1000 samples in
       mode 3, error at most 0.018 samples, pass). Use case 1 (top-uc1,
       outside CI) misses its timing target, see the known-issues list.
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
       error withheld across a bank change and a discontinuity, pass). The
       table reload under traffic of use case 2 is not written yet.
   * - DR-9
     - The acceptance runs were planned as shortened tests, but a shortened
       use case 3 cannot show 95%. The full runs total about 255 million
       cycles.
     - medium
     - The acceptance runs are run in full as parallel fixed-seed jobs.
     - top-acceptance holds the full runs, outside make test. Not met in this
       release (see the known-issues list).
   * - DR-10
     - Pilot shift 2 in mode 3 needs 2809 grid entries, more than the
       2048-word store and the 2048-point profile transform. Shift 1 needs more
       store accesses than a single port gives.
     - low
     - The sequencer refuses a shift below 3.
     - csr_commit (shift 2 refused with the error status and the interrupt,
       pass).

One finding was not taken. A budget reviewer read the corner case "90% of
+-1/(2 dfSP), for example 170.62 samples either way in mode 2" as a test at
+-170.62 samples, which is 0.05 samples from the estimator's wrap and cannot be
resolved. The requirement asks for 90% of the range, and 170.62 is the range
itself in mode 2 in the reference study, so the test runs at +-153.6 samples.
