// =============================================================================
// jcs_loop_chk.sv : jcs_loop assertions, bound into the unit
// =============================================================================
module jcs_loop_chk
  import jcs_pkg::*;
#(
    parameter int HOLD_BITS = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input sync_state_e                    state_q,
    input logic                           enter_search,
    input logic                           boundary,
    input logic                           confirmed,
    input logic                           err_valid,
    input logic                           err_pending_q,
    input logic                           calc_wait_q,
    input logic                           calc_done,
    input logic                           cmd_valid,
    input logic signed [     SHIFT_W-1:0] shift,
    input logic signed [      STEP_W-1:0] step,
    input logic signed [       NCO_W-1:0] nco_corr,
    input logic signed [      RATE_W-1:0] rate,
    input logic signed [      TERR_W-1:0] r,
    input logic signed [      TERR_W-1:0] r_limit,
    input logic                           sp_phase_ok,
    input logic                           reacquire,
    input logic                           ev_lock,
    input logic                           ev_unlock,
    input logic                           timing_jump,
    input logic        [   HOLD_BITS-1:0] hold,
    input logic        [MAX_BRANCHES-1:0] branch_good,
    input logic                           error_done,
    input logic                           error_jump,
    input logic                           change,
    input logic        [    BRANCH_W-1:0] primary,
    input logic        [             1:0] profile_symbols,
    input logic        [             1:0] prof_span
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // State sequence
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (state_q inside {ST_SEARCH, ST_FREQ, ST_PHASE, ST_TRACK, ST_LOCKED});

  a_state_order :
  assert property ($changed(
      state_q
  ) |-> (state_q == ST_SEARCH) || ($past(
      state_q
  ) == ST_SEARCH && state_q == ST_FREQ) || ($past(
      state_q
  ) == ST_FREQ && state_q inside {ST_PHASE, ST_TRACK}) || ($past(
      state_q
  ) == ST_PHASE && state_q == ST_TRACK) || ($past(
      state_q
  ) == ST_TRACK && state_q == ST_LOCKED));

  a_phase_only_tracking :
  assert property (sp_phase_ok |-> state_q inside {ST_TRACK, ST_LOCKED});

  a_lock_event :
  assert property (ev_lock |-> state_q == ST_LOCKED && $past(state_q) == ST_TRACK);

  a_unlock_event :
  assert property (ev_unlock |-> state_q == ST_SEARCH && $past(state_q) == ST_LOCKED);

  a_reacquire_pulse :
  assert property (reacquire |=> !reacquire);

  a_reacquire_search :
  assert property (reacquire |-> state_q == ST_SEARCH);

  // ---------------------------------------------------------------------------
  // Commands land at a boundary and never straddle one
  // ---------------------------------------------------------------------------
  a_cmd_cleared :
  assert property (boundary |=> !cmd_valid);

  a_cmd_stable :
  assert property (cmd_valid && !boundary && !enter_search |=> $stable(shift) && $stable(step));

  a_cmd_idle_zero :
  assert property (!cmd_valid |-> shift == '0 && step == '0);

  a_step_range :
  assert property (step >= -STEP_W'(2048) && step <= STEP_W'(2047));

  a_cmd_tracking :
  assert property (cmd_valid |-> state_q inside {ST_TRACK, ST_LOCKED});

  a_jump_with_cmd :
  assert property (timing_jump |-> cmd_valid);

  // ---------------------------------------------------------------------------
  // Guard-centering hold and branch quality
  // ---------------------------------------------------------------------------
  a_jump_holds :
  assert property (timing_jump && !boundary && !enter_search |-> hold != '0);

  a_hold_cleared :
  assert property (enter_search |=> hold == '0);

  a_verdict_holds :
  assert property (error_done && error_jump && state_q != ST_SEARCH |-> hold != '0);

  a_verdict_after_calc :
  assert property (error_done |-> $past(calc_done && calc_wait_q));

  a_good_search :
  assert property (enter_search |=> branch_good == '1);

  // ---------------------------------------------------------------------------
  // Actuators move only at a boundary, a confirmation or a return to SEARCH
  // ---------------------------------------------------------------------------
  // A reset clears the actuators too. The disable clause does not cover the
  // cycle after a one-cycle reset, where the cleared value first shows.
  a_rate_at_boundary :
  assert property ($changed(rate) |-> $past(boundary || enter_search || !rst_n));

  a_r_at_boundary :
  assert property ($changed(r) |-> $past(boundary || enter_search || !rst_n));

  a_nco_at_boundary :
  assert property ($changed(nco_corr) |-> $past(boundary || enter_search || confirmed || !rst_n));

  a_r_range :
  assert property (r >= -r_limit && r <= r_limit);

  // ---------------------------------------------------------------------------
  // One error per symbol, finished before the next one
  // ---------------------------------------------------------------------------
  a_error_spacing :
  assert property (err_valid |-> !err_pending_q && !calc_wait_q);

  a_done_expected :
  assert property (calc_done |-> calc_wait_q);

  // ---------------------------------------------------------------------------
  // Profile span and primary branch
  // ---------------------------------------------------------------------------
  // The span of a grid transfer must not change within a symbol, because
  // jcs_eq and the scanner sample it at different points of that symbol
  a_span_at_boundary :
  assert property ($changed(profile_symbols) |-> $past(boundary || enter_search || !rst_n));

  a_span_track :
  assert property (profile_symbols != '0 |-> state_q inside {ST_TRACK, ST_LOCKED});

  a_prof_span_follows :
  assert property (boundary && !enter_search |=> prof_span == $past(profile_symbols));

  a_primary_events :
  assert property ($changed(primary) |-> $past(confirmed || change || err_valid || !rst_n));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_locked :
  cover property (ev_lock);
  c_unlocked :
  cover property (ev_unlock);
  c_clipped_cmd :
  cover property (cmd_valid && boundary && shift < -SHIFT_W'(64));
  c_jump :
  cover property (timing_jump && boundary);
  c_direct_track :
  cover property ($past(state_q) == ST_FREQ && state_q == ST_TRACK);
  c_short_profile :
  cover property (profile_symbols != '0 && boundary);
  c_primary_switch :
  cover property ($changed(primary) && $past(err_valid));

endmodule

bind jcs_loop jcs_loop_chk u_loop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state_q        (state_q),
    .enter_search   (enter_search),
    .boundary       (sync.boundary),
    .confirmed      (acq.confirmed),
    .err_valid      (err.valid),
    .err_pending_q  (err_pending_q),
    .calc_wait_q    (calc_wait_q),
    .calc_done      (calc_done),
    .cmd_valid      (cmd_valid_q),
    .shift          (cmd_shift_q),
    .step           (cmd_step_q),
    .nco_corr       (nco_q),
    .rate           (rate_q),
    .r              (r_q),
    .r_limit        (TERR_W'(jcs_pkg::guard_len(mode_q, guard_q)) <<< 11),
    .sp_phase_ok    (sp_phase_ok_q),
    .reacquire      (reacquire_q),
    .ev_lock        (ev_lock_q),
    .ev_unlock      (ev_unlock_q),
    .timing_jump    (timing_jump_q),
    .hold           (hold_q),
    .branch_good    (branch_good_q),
    .error_done     (error_done_q),
    .error_jump     (error_jump_q),
    .change         (acq.change),
    .primary        (primary_q),
    .profile_symbols(span_q),
    .prof_span      (prof_span_q)
);
