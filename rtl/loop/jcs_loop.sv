// =============================================================================
// jcs_loop.sv : synchronization state machine and closed loops
// =============================================================================
module jcs_loop
  import jcs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jcs_cfg_if.unit  cfg,
          jcs_acq_if.loop  acq,
          jcs_sync_if.dst  sync,
          jcs_err_if.dst   err,
          jcs_ctl_if.loop  ctl,
          jcs_stat_if.loop stat
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int COUNT_W = 6;
  localparam logic [COUNT_W-1:0] FREQ_LIMIT = COUNT_W'(4);
  localparam logic [COUNT_W-1:0] PHASE_LIMIT = COUNT_W'(5);
  localparam logic [COUNT_W-1:0] TRACK_LIMIT = COUNT_W'(16);
  localparam logic [COUNT_W-1:0] TRACK_LIMIT_LONG = COUNT_W'(32);
  localparam int APPLIED_W = 25;  // shift and step, Q.12 samples
  localparam int MOVED_W = 26;  // applied plus rate drift, Q.12 samples
  localparam int MIX_W = 30;
  localparam int ABS_W = TERR_W + 1;
  localparam int HOLD_W = 4;
  localparam logic [HOLD_W-1:0] HOLD_WINDOWS = HOLD_W'(8);
  localparam int PATH_W = SHIFT_W + 2;
  localparam logic [SYM_W-1:0] STORE_CLEAN = SYM_W'(5);
  localparam logic [COUNT_W-1:0] SHORT_WINDOWS = COUNT_W'(4);
  localparam int SWITCH_W = 2;
  localparam logic [SWITCH_W-1:0] SWITCH_RECORDS = SWITCH_W'(2);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sync_state_e                    state_q;
  mode_e                          mode_q;
  guard_e                         guard_q;
  logic signed [       NCO_W-1:0] nco_q;
  logic signed [       NCO_W-1:0] nco_next_q;
  logic signed [      RATE_W-1:0] rate_q;
  logic signed [      RATE_W-1:0] rate_next_q;
  logic signed [      TERR_W-1:0] r_q;
  logic signed [      TERR_W-1:0] r_next_q;
  logic signed [      TERR_W-1:0] r_move_q;
  logic signed [       ABS_W-1:0] lock_terr;
  logic                           cmd_valid_q;
  logic signed [     SHIFT_W-1:0] cmd_shift_q;
  logic signed [      STEP_W-1:0] cmd_step_q;
  logic        [             1:0] sp_phase_q;
  logic                           sp_phase_ok_q;
  logic                           timing_jump_q;
  logic                           error_done_q;
  logic        [       SYM_W-1:0] error_symbol_q;
  logic                           error_jump_q;
  logic        [MAX_BRANCHES-1:0] branch_good_q;
  logic        [    BRANCH_W-1:0] primary_q;
  logic        [    SWITCH_W-1:0] switch_count_q;
  logic                           grid_other_q;
  logic        [             1:0] span_q;
  logic        [             1:0] prof_span_q;
  logic                           short_failed_q;
  logic        [      HOLD_W-1:0] hold_q;
  logic                           skip_pending_q;
  logic                           store_wait_q;
  logic                           skip_armed_q;
  logic                           carrier_skip_q;
  logic                           reacquire_q;
  logic                           ev_lock_q;
  logic                           ev_unlock_q;
  logic        [     COUNT_W-1:0] windows_q;
  logic                           landed_q;
  logic        [       SYM_W-1:0] land_symbol_q;
  logic        [       SYM_W-1:0] last_symbol_q;
  logic signed [   APPLIED_W-1:0] applied_q       [2];
  logic signed [     MOVED_W-1:0] moved_q         [3];

  // Error snapshot
  logic                           err_pending_q;
  logic                           err_late_q;
  logic                           calc_wait_q;
  logic        [       SYM_W-1:0] err_symbol_q;
  logic signed [      TERR_W-1:0] err_terr_q;
  logic                           err_terr_ok_q;
  logic signed [       ANG_W-1:0] err_cerr_q;
  logic                           err_cerr_ok_q;
  logic        [    METRIC_W-1:0] err_energy_q;
  logic        [             1:0] err_span_q;
  logic signed [      IOFF_W-1:0] err_ioff_q;
  logic                           err_ioff_ok_q;
  logic        [             1:0] err_phase_q;
  logic                           err_phase_ok_q;
  logic                           err_prof_ok_q;
  logic signed [     SHIFT_W-1:0] err_first_q;
  logic signed [     SHIFT_W-1:0] err_last_q;
  logic        [       ABS_W-1:0] terr_abs_q;
  logic        [       ANG_W-1:0] cerr_abs_q;

  // Lock detector inputs
  logic                           det_update_q;
  logic        [             2:0] det_valid_q;
  logic        [             2:0] det_good_q;
  logic        [             2:0] det_bad_q;
  logic        [             2:0] locked;
  logic        [    METRIC_W-1:0] energy_loss_q;
  logic        [       ABS_W-1:0] predicted_abs;
  logic                           verdict_q;
  logic                           settled_q;

  // Symbol parameters held for the datapath
  gains_t                         gains_q;
  logic        [             1:0] delay_q;

  // ---------------------------------------------------------------------------
  // Datapath handshake
  // ---------------------------------------------------------------------------
  logic                           calc_start;
  logic                           calc_clear;
  logic                           calc_busy;
  logic                           calc_done;
  logic                           calc_cmd_ok;
  logic signed [     SHIFT_W-1:0] calc_shift;
  logic signed [      STEP_W-1:0] calc_step;
  logic signed [      TERR_W-1:0] calc_r;
  logic                           calc_guard_far;
  logic                           calc_prof_seen;
  logic signed [      TERR_W-1:0] calc_predicted;
  logic                           calc_jump;
  logic                           calc_rate_ok;
  logic signed [      RATE_W-1:0] calc_rate;
  logic                           calc_nco_ok;
  logic signed [       NCO_W-1:0] calc_nco;

  // ---------------------------------------------------------------------------
  // Boundary bookkeeping pipeline
  // ---------------------------------------------------------------------------
  logic        [             3:0] book_valid_q;
  logic signed [     SHIFT_W-1:0] book_shift_q;
  logic signed [      STEP_W-1:0] book_step_q;
  logic signed [      RATE_W-1:0] book_rate_old_q;
  logic signed [      RATE_W-1:0] book_rate_new_q;
  logic signed [   APPLIED_W-1:0] book_applied_q;
  logic signed [       MIX_W-1:0] book_mix_q;
  logic signed [       MIX_W-1:0] book_half_q;
  logic signed [     MOVED_W-1:0] book_drift_q;
  logic                           book_busy;

  assign book_busy = sync.boundary || (book_valid_q != '0);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic firmware_stop;
  logic change_stop;
  logic timeout;
  logic commit;
  logic commit_loss;
  logic enter_search;
  logic take_error;
  logic tracking;
  logic symbol_ok;
  logic skip_now;
  logic signed [NCO_W-1:0] nco_kept;
  logic carrier_skip;
  logic carrier_ok;
  logic freq_done;
  logic phase_done;
  logic [COUNT_W-1:0] windows_next;
  logic [1:0] span_next;

  assign tracking      = (state_q == ST_TRACK) || (state_q == ST_LOCKED);
  assign firmware_stop = !cfg.cfg.enable || cfg.restart;
  assign change_stop   = acq.change && (state_q != ST_SEARCH);
  assign windows_next  = (windows_q == '1) ? windows_q : windows_q + 1'b1;

  // TRACK runs twice as long while the carrier and pattern detectors are
  // locked, so that guard centering can walk r across a long echo
  always_comb begin
    timeout = 1'b0;
    if (sync.boundary) begin
      case (state_q)
        ST_FREQ: timeout = (windows_next >= FREQ_LIMIT);
        ST_PHASE: timeout = (windows_next >= PHASE_LIMIT);
        ST_TRACK:
        timeout = (windows_next >= ((locked[2:1] == 2'b11) ? TRACK_LIMIT_LONG : TRACK_LIMIT));
        default: timeout = 1'b0;
      endcase
    end
  end

  assign commit = calc_wait_q && calc_done;
  assign commit_loss = verdict_q && (state_q == ST_LOCKED) && (locked != 3'b111);
  assign enter_search = firmware_stop || acq.dropout || change_stop || timeout || commit_loss;
  assign take_error = err_pending_q && !book_busy && !calc_busy && !calc_wait_q;
  assign symbol_ok = (err_symbol_q == last_symbol_q);
  assign skip_now = skip_armed_q && (err_symbol_q == land_symbol_q);
  assign nco_kept = sync.boundary ? nco_next_q : nco_q;

  // In LOCKED the timing lock detector leaves out the set-point move of the
  // last boundary, which the window only follows one boundary later, so that
  // guard centering cannot lose the lock. TRACK keeps the raw error, so LOCKED
  // is not taken while the window still follows r.
  assign lock_terr = ABS_W'(err.terr) - ((state_q == ST_LOCKED) ? ABS_W'(r_move_q) : '0);

  // The carrier error of the window after the landing window compares it with
  // a window taken at the old NCO word, so it is not used either
  assign carrier_skip = carrier_skip_q && (err_symbol_q == land_symbol_q + 1'b1);
  assign carrier_ok = err_cerr_ok_q && !carrier_skip;
  assign calc_start = take_error && tracking && !enter_search && !skip_now;

  // Pattern phase decided on the same symbol as the integer offset skips PHASE
  assign freq_done = take_error && (state_q == ST_FREQ) && err_ioff_ok_q;
  assign phase_done = take_error && (state_q == ST_PHASE) && landed_q &&
                      (err_symbol_q != land_symbol_q) && err_phase_ok_q;
  assign calc_clear = enter_search || phase_done || (freq_done && err_phase_ok_q);

  // ---------------------------------------------------------------------------
  // Primary branch by pilot coherence
  // ---------------------------------------------------------------------------
  // A coherent branch replaces an incoherent primary after SWITCH_RECORDS
  // records in a row, so a branch near the threshold does not toggle it
  logic                switch_found;
  logic [BRANCH_W-1:0] switch_branch;

  always_comb begin
    switch_found  = 1'b0;
    switch_branch = primary_q;
    for (int b = MAX_BRANCHES - 1; b >= 0; b--) begin
      if (err.coherent[b] && (BRANCH_W'(b) != primary_q)) begin
        switch_found  = 1'b1;
        switch_branch = BRANCH_W'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain set
  // ---------------------------------------------------------------------------
  gains_t gains_sel;

  // Guard centering in TRACK keeps the acquisition r_k whatever the force,
  // because the TRACK time-out is sized for the walk of that gain
  always_comb begin
    case (cfg.cfg.gain_force)
      GAIN_FORCE_ACQ:   gains_sel = cfg.cfg.gain_acq;
      GAIN_FORCE_TRACK: gains_sel = cfg.cfg.gain_trk;
      default:          gains_sel = (state_q == ST_LOCKED) ? cfg.cfg.gain_trk : cfg.cfg.gain_acq;
    endcase
    if (state_q == ST_TRACK) begin
      gains_sel.r_k = cfg.cfg.gain_acq.r_k;
    end
  end

  // ---------------------------------------------------------------------------
  // Error capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_symbol_q   <= '0;
      err_terr_q     <= '0;
      err_terr_ok_q  <= 1'b0;
      err_cerr_q     <= '0;
      err_cerr_ok_q  <= 1'b0;
      err_energy_q   <= '0;
      err_span_q     <= '0;
      err_ioff_q     <= '0;
      err_ioff_ok_q  <= 1'b0;
      err_phase_q    <= '0;
      err_phase_ok_q <= 1'b0;
      err_prof_ok_q  <= 1'b0;
      err_first_q    <= '0;
      err_last_q     <= '0;
      terr_abs_q     <= '0;
      cerr_abs_q     <= '0;
      energy_loss_q  <= '0;
    end else begin
      if (err.valid) begin
        err_symbol_q   <= err.symbol;
        err_terr_q     <= err.terr;
        err_terr_ok_q  <= err.terr_ok;
        err_cerr_q     <= err.cerr;
        err_cerr_ok_q  <= err.cerr_ok;
        err_energy_q   <= err.energy;
        err_span_q     <= prof_span_q;
        err_ioff_q     <= err.ioff;
        err_ioff_ok_q  <= err.ioff_ok;
        err_phase_q    <= err.phase;
        err_phase_ok_q <= err.phase_ok;
        err_prof_ok_q  <= err.prof_ok;
        err_first_q    <= err.prof_first;
        err_last_q     <= err.prof_last;
        terr_abs_q     <= lock_terr[ABS_W-1] ? ABS_W'(-lock_terr) : ABS_W'(lock_terr);
        cerr_abs_q     <= err.cerr[ANG_W-1] ? ANG_W'(-err.cerr) : ANG_W'(err.cerr);
      end
      energy_loss_q <= cfg.cfg.lock.energy_thr - (cfg.cfg.lock.energy_thr >> 3);
    end
  end

  // ---------------------------------------------------------------------------
  // Lock detector inputs
  // ---------------------------------------------------------------------------
  // In TRACK the timing detector judges the Smith-predicted error, that is the
  // error of the window already placed by the corrections applied so far, so
  // it locks one record after the first correction rather than two. LOCKED
  // keeps the measured error.
  assign predicted_abs = calc_predicted[TERR_W-1] ? ABS_W'(-calc_predicted) :
                                                    ABS_W'(calc_predicted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_update_q <= 1'b0;
      det_valid_q  <= '0;
      det_good_q   <= '0;
      det_bad_q    <= '0;
    end else begin
      det_update_q <= commit && !enter_search;
      if (calc_start) begin
        det_valid_q <= {1'b1, carrier_ok, err_terr_ok_q};
        det_good_q <= {
          err_energy_q >= cfg.cfg.lock.energy_thr,
          cerr_abs_q <= ANG_W'(cfg.cfg.lock.cerr_thr),
          terr_abs_q <= ABS_W'(cfg.cfg.lock.terr_thr)
        };
        det_bad_q <= {
          err_energy_q < energy_loss_q,
          cerr_abs_q > (ANG_W'(cfg.cfg.lock.cerr_thr) << 1),
          terr_abs_q > (ABS_W'(cfg.cfg.lock.terr_thr) << 1)
        };
      end
      if (commit && (state_q == ST_TRACK)) begin
        det_valid_q[0] <= calc_cmd_ok;
        det_good_q[0]  <= predicted_abs <= ABS_W'(cfg.cfg.lock.terr_thr);
        det_bad_q[0]   <= predicted_abs > (ABS_W'(cfg.cfg.lock.terr_thr) << 1);
      end
    end
  end

  for (genvar d = 0; d < 3; d++) begin : g_lock
    jcs_loop_lock u_lock (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (calc_clear),
        .update    (det_update_q && det_valid_q[d]),
        .good      (det_good_q[d]),
        .bad       (det_bad_q[d]),
        .lock_count(cfg.cfg.lock.lock_count),
        .loss_count(cfg.cfg.lock.loss_count),
        .locked    (locked[d])
    );
  end

  // ---------------------------------------------------------------------------
  // Ambiguous profile paths
  // ---------------------------------------------------------------------------
  // The profile of the whole store repeats every N/3 samples and that of one
  // symbol every N/12. A path further from the reference path than the period
  // less Ng can lie on either side, which happens at guard 1/4 with the whole
  // store and at guard 1/16 with one symbol. The side comes from the extents
  // of the guard-correlation pulse, with a margin of Ng/8. At guards 1/8 and
  // 1/4 one symbol's profile only tells a single path, so any path beyond the
  // lobe of a single path (N/1024) sends guard centering to the whole store.
  typedef enum logic [1:0] {
    SIDE_NONE,
    SIDE_AFTER,
    SIDE_BEFORE
  } side_e;

  function automatic logic signed [PATH_W-1:0] profile_period(mode_e mode, logic [1:0] span);
    case ({
      span != '0, mode
    })
      {1'b0, MODE_1} : return PATH_W'(683);
      {1'b0, MODE_2} : return PATH_W'(1365);
      {1'b0, MODE_3} : return PATH_W'(2731);
      {1'b1, MODE_1} : return PATH_W'(171);
      {1'b1, MODE_2} : return PATH_W'(341);
      default:         return PATH_W'(683);
    endcase
  endfunction

  localparam logic signed [PATH_W-1:0] NEVER_AMBIGUOUS = PATH_W'(4095);

  function automatic logic signed [PATH_W-1:0] ambiguous_distance(mode_e mode, guard_e guard,
                                                                  logic [1:0] span);
    if (span == '0 && guard == GUARD_1_4) begin
      case (mode)
        MODE_1:  return PATH_W'(170);
        MODE_2:  return PATH_W'(341);
        default: return PATH_W'(682);
      endcase
    end else if (span != '0 && guard == GUARD_1_16) begin
      case (mode)
        MODE_1:  return PATH_W'(42);
        MODE_2:  return PATH_W'(85);
        default: return PATH_W'(170);
      endcase
    end else if (span != '0 && guard != GUARD_1_32) begin
      case (mode)
        MODE_1:  return PATH_W'(2);
        MODE_2:  return PATH_W'(4);
        default: return PATH_W'(8);
      endcase
    end
    return NEVER_AMBIGUOUS;
  endfunction

  // One symbol's pilots over the first windows of TRACK, the whole store after
  // them and after the first one-symbol profile with an ambiguous path
  always_comb begin
    span_next = 2'd0;
    if ((state_q == ST_TRACK) && (windows_next < SHORT_WINDOWS) && !short_failed_q) begin
      span_next = 2'd1;
    end
  end

  function automatic logic signed [PATH_W-1:0] clip_path(logic signed [PATH_W-1:0] value);
    if (value > PATH_W'(2047)) begin
      return PATH_W'(2047);
    end else if (value < -PATH_W'(2048)) begin
      return -PATH_W'(2048);
    end
    return value;
  endfunction

  side_e                     side_q;
  logic signed [ PATH_W-1:0] pulse_spread_q;
  logic                      pulse_seen_q;
  logic signed [ PATH_W-1:0] side_margin;
  logic signed [ PATH_W-1:0] ambiguous_limit;
  logic signed [ PATH_W-1:0] first_path;
  logic signed [ PATH_W-1:0] last_path;
  logic signed [ PATH_W-1:0] first_moved;
  logic signed [ PATH_W-1:0] last_moved;
  logic                      first_ambiguous;
  logic                      last_ambiguous;
  logic                      foldable;
  logic                      unresolved;
  logic                      prof_ok_q;
  logic        [  SYM_W-1:0] store_age;
  logic                      store_clean;
  logic                      store_whole;
  logic signed [SHIFT_W-1:0] prof_first_q;
  logic signed [SHIFT_W-1:0] prof_last_q;

  assign side_margin = PATH_W'(guard_len(mode_q, guard_q) >> 3);
  assign ambiguous_limit = ambiguous_distance(mode_q, guard_q, err_span_q);
  assign first_ambiguous = PATH_W'(err_first_q) < -ambiguous_limit;
  assign last_ambiguous = PATH_W'(err_last_q) > ambiguous_limit;
  assign foldable = (err_span_q == '0) || (guard_q == GUARD_1_16) || (guard_q == GUARD_1_32);
  assign unresolved = (first_ambiguous || last_ambiguous) && (!foldable || side_q == SIDE_NONE);

  // The profile of a record comes from the store of the four windows before
  // it, or from the k windows before it with a span of k, so after an integer
  // correction the first clean one is that of the fifth or the (k + 1)th
  // record after the landing window
  assign store_age = err_symbol_q - land_symbol_q;
  assign store_whole = !skip_pending_q && !store_age[SYM_W-1] && (store_age >= STORE_CLEAN);
  assign store_clean     = !store_wait_q ||
                           (!skip_pending_q && !store_age[SYM_W-1] &&
                            (store_age >= ((err_span_q == '0) ? STORE_CLEAN :
                                                                SYM_W'(err_span_q) + 1'b1)));

  always_comb begin
    first_path  = PATH_W'(err_first_q);
    last_path   = PATH_W'(err_last_q);
    first_moved = clip_path(first_path + profile_period(mode_q, err_span_q));
    last_moved  = clip_path(last_path - profile_period(mode_q, err_span_q));
    if (first_ambiguous && foldable && side_q == SIDE_AFTER) begin
      first_path = first_moved;
    end
    if (last_ambiguous && foldable && side_q == SIDE_BEFORE) begin
      last_path = last_moved;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enter_search) begin
      side_q         <= SIDE_NONE;
      pulse_spread_q <= '0;
      pulse_seen_q   <= 1'b0;
      prof_ok_q      <= 1'b0;
      prof_first_q   <= '0;
      prof_last_q    <= '0;
    end else begin
      pulse_seen_q <= acq.pulse_valid;
      if (acq.pulse_valid) begin
        pulse_spread_q <= PATH_W'(acq.pulse_trail) - PATH_W'(acq.pulse_lead);
      end
      if (pulse_seen_q) begin
        side_q <= (pulse_spread_q > side_margin) ? SIDE_AFTER :
                  (pulse_spread_q < -side_margin) ? SIDE_BEFORE : SIDE_NONE;
      end

      // Without a side, an ambiguous profile leaves r alone
      prof_ok_q <= err_prof_ok_q && store_clean && !unresolved;
      prof_first_q <= SHIFT_W'((first_path < last_path) ? first_path : last_path);
      prof_last_q <= SHIFT_W'((first_path > last_path) ? first_path : last_path);
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary bookkeeping
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || enter_search) begin
      book_valid_q    <= '0;
      book_shift_q    <= '0;
      book_step_q     <= '0;
      book_rate_old_q <= '0;
      book_rate_new_q <= '0;
      book_applied_q  <= '0;
      book_mix_q      <= '0;
      book_half_q     <= '0;
      book_drift_q    <= '0;
    end else begin
      book_valid_q <= {book_valid_q[2:0], sync.boundary};
      if (sync.boundary) begin
        book_shift_q    <= sync.shift_applied;
        book_step_q     <= sync.step_applied;
        book_rate_old_q <= rate_q;
        book_rate_new_q <= rate_next_q;
      end
      if (book_valid_q[0]) begin
        book_applied_q <= (APPLIED_W'(book_shift_q) <<< FRAC_BITS) + APPLIED_W'(book_step_q);
        book_mix_q <= (MIX_W'(book_rate_old_q) <<< (2 + int'(guard_q))) + MIX_W'(book_rate_new_q);
      end
      // Rate drift (Ng * new + N * old) * 2^-20, rounded half up
      if (book_valid_q[1]) begin
        book_half_q <= book_mix_q >>> (10 + int'(guard_q) - int'(mode_q));
      end
      if (book_valid_q[2]) begin
        book_drift_q <= MOVED_W'((book_half_q + MIX_W'(1)) >>> 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State machine and actuators
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ST_SEARCH;
      mode_q         <= MODE_1;
      guard_q        <= GUARD_1_4;
      nco_q          <= '0;
      nco_next_q     <= '0;
      rate_q         <= '0;
      rate_next_q    <= '0;
      r_q            <= '0;
      r_next_q       <= '0;
      r_move_q       <= '0;
      cmd_valid_q    <= 1'b0;
      cmd_shift_q    <= '0;
      cmd_step_q     <= '0;
      sp_phase_q     <= '0;
      sp_phase_ok_q  <= 1'b0;
      timing_jump_q  <= 1'b0;
      branch_good_q  <= '1;
      primary_q      <= '0;
      switch_count_q <= '0;
      grid_other_q   <= 1'b0;
      span_q         <= '0;
      prof_span_q    <= '0;
      short_failed_q <= 1'b0;
      verdict_q      <= 1'b0;
      settled_q      <= 1'b0;
      hold_q         <= '0;
      skip_pending_q <= 1'b0;
      store_wait_q   <= 1'b0;
      skip_armed_q   <= 1'b0;
      carrier_skip_q <= 1'b0;
      reacquire_q    <= 1'b0;
      ev_lock_q      <= 1'b0;
      ev_unlock_q    <= 1'b0;
      windows_q      <= '0;
      landed_q       <= 1'b0;
      land_symbol_q  <= '0;
      last_symbol_q  <= '0;
      applied_q      <= '{default: '0};
      moved_q        <= '{default: '0};
      err_pending_q  <= 1'b0;
      err_late_q     <= 1'b0;
      calc_wait_q    <= 1'b0;
      gains_q        <= '0;
      delay_q        <= 2'd2;
    end else begin
      reacquire_q <= 1'b0;
      ev_lock_q   <= 1'b0;
      ev_unlock_q <= 1'b0;
      verdict_q   <= 1'b0;

      // Each confirmed pair starts from the branch of larger correlation
      // energy until the error records judge the branches
      if (acq.confirmed || acq.change) begin
        primary_q      <= acq.peak_branch;
        switch_count_q <= '0;
        grid_other_q   <= 1'b0;
      end

      if (enter_search) begin
        // The carrier correction is kept for the next acquisition, which
        // measures its fractional offset against it, and cleared only by
        // firmware
        state_q        <= ST_SEARCH;
        nco_q          <= firmware_stop ? '0 : nco_kept;
        nco_next_q     <= firmware_stop ? '0 : nco_kept;
        rate_q         <= '0;
        rate_next_q    <= '0;
        r_q            <= '0;
        r_next_q       <= '0;
        r_move_q       <= '0;
        cmd_valid_q    <= 1'b0;
        cmd_shift_q    <= '0;
        cmd_step_q     <= '0;
        sp_phase_q     <= '0;
        sp_phase_ok_q  <= 1'b0;
        timing_jump_q  <= 1'b0;
        branch_good_q  <= '1;
        switch_count_q <= '0;
        span_q         <= '0;
        prof_span_q    <= '0;
        short_failed_q <= 1'b0;
        verdict_q      <= 1'b0;
        settled_q      <= 1'b0;
        hold_q         <= '0;
        skip_pending_q <= 1'b0;
        store_wait_q   <= 1'b0;
        skip_armed_q   <= 1'b0;
        carrier_skip_q <= 1'b0;
        windows_q      <= '0;
        landed_q       <= 1'b0;
        land_symbol_q  <= '0;
        last_symbol_q  <= '0;
        applied_q      <= '{default: '0};
        moved_q        <= '{default: '0};
        err_pending_q  <= 1'b0;
        err_late_q     <= 1'b0;
        calc_wait_q    <= 1'b0;
        reacquire_q    <= (state_q != ST_SEARCH);
        ev_unlock_q    <= (state_q == ST_LOCKED) && !firmware_stop;
      end else begin

        // Pair confirmed
        if (acq.confirmed && (state_q == ST_SEARCH)) begin
          state_q    <= ST_FREQ;
          mode_q     <= acq.mode;
          guard_q    <= acq.guard;
          nco_q      <= nco_q + acq.frac_word;
          nco_next_q <= nco_q + acq.frac_word;
          windows_q  <= '0;
        end

        // Symbol boundary
        if (sync.boundary) begin
          cmd_valid_q   <= 1'b0;
          cmd_shift_q   <= '0;
          cmd_step_q    <= '0;
          timing_jump_q <= 1'b0;
          rate_q        <= rate_next_q;
          nco_q         <= nco_next_q;
          r_q           <= r_next_q;
          r_move_q      <= r_next_q - r_q;
          last_symbol_q <= sync.symbol;
          windows_q     <= windows_next;
          prof_span_q   <= span_q;
          span_q        <= span_next;
          if ((state_q == ST_PHASE) && !landed_q) begin
            landed_q      <= 1'b1;
            land_symbol_q <= sync.symbol;
          end
          if (skip_pending_q) begin
            skip_pending_q <= 1'b0;
            skip_armed_q   <= 1'b1;
            carrier_skip_q <= 1'b1;
            land_symbol_q  <= sync.symbol;
          end
          if (hold_q != '0) begin
            hold_q <= hold_q - 1'b1;
          end
          if (err_pending_q || calc_wait_q) begin
            err_late_q <= 1'b1;
          end
        end
        if (book_valid_q[3]) begin
          applied_q <= '{book_applied_q, applied_q[0]};
          moved_q   <= '{MOVED_W'(book_applied_q) + book_drift_q, moved_q[0], moved_q[1]};
        end

        // Error of the current symbol
        if (take_error) begin
          err_pending_q <= 1'b0;
          case (state_q)
            ST_FREQ: begin
              if (freq_done) begin
                nco_next_q <= nco_q + (NCO_W'(err_ioff_q) <<< (18 - int'(mode_q)));
                windows_q  <= '0;
                landed_q   <= 1'b0;
                if (err_phase_ok_q) begin
                  sp_phase_q     <= err_phase_q;
                  sp_phase_ok_q  <= 1'b1;
                  state_q        <= ST_TRACK;
                  // jcs_eq stores the pilots of the window in flight at the
                  // landing, whose carriers are off by ioff
                  skip_pending_q <= (err_ioff_q != '0);
                  store_wait_q   <= (err_ioff_q != '0);
                  // A timing error measured with this offset and phase is
                  // taken again in TRACK, after the datapath has been cleared.
                  err_pending_q  <= err_terr_ok_q;
                end else begin
                  state_q <= ST_PHASE;
                end
              end
            end
            ST_PHASE: begin
              if (phase_done) begin
                sp_phase_q    <= err_phase_q;
                sp_phase_ok_q <= 1'b1;
                state_q       <= ST_TRACK;
                windows_q     <= '0;
              end
            end
            ST_TRACK, ST_LOCKED: begin
              skip_armed_q <= 1'b0;
              // The whole store stays mixed until the fifth record, whatever
              // the span of this one
              if (store_whole) begin
                store_wait_q <= 1'b0;
              end
              if (err_prof_ok_q && store_clean && (err_span_q != '0) &&
                  (first_ambiguous || last_ambiguous)) begin
                short_failed_q <= 1'b1;
              end
              if (!skip_now) begin
                carrier_skip_q <= 1'b0;
              end
              if (!skip_now) begin
                calc_wait_q <= 1'b1;
                gains_q     <= gains_sel;
                delay_q     <= cfg.cfg.delay[pair_index(mode_q, guard_q)];
              end
            end
            default: ;
          endcase
        end

        // New error, after the one just taken
        if (err.valid) begin
          err_pending_q <= 1'b1;
          err_late_q    <= 1'b0;
          // With every branch coherent the grid branch alternates, so that
          // guard centering sees the paths of both (DR-18)
          grid_other_q <= tracking && (err.coherent == '1) && !grid_other_q;
          if (tracking) begin
            branch_good_q <= err.coherent;
            if (!err.coherent[primary_q] && switch_found) begin
              if (switch_count_q + 1'b1 >= SWITCH_RECORDS) begin
                primary_q      <= switch_branch;
                switch_count_q <= '0;
              end else begin
                switch_count_q <= switch_count_q + 1'b1;
              end
            end else begin
              switch_count_q <= '0;
            end
          end
        end

        // Datapath results
        if (commit) begin
          calc_wait_q <= 1'b0;
          if (calc_cmd_ok) begin
            r_next_q <= calc_r;
            if (!err_late_q && !sync.boundary) begin
              cmd_valid_q   <= 1'b1;
              cmd_shift_q   <= calc_shift;
              cmd_step_q    <= calc_step;
              timing_jump_q <= calc_jump;
            end
          end
          if (calc_jump) begin
            hold_q <= HOLD_WINDOWS;
          end
          if (calc_rate_ok) begin
            rate_next_q <= calc_rate;
          end
          if (calc_nco_ok) begin
            nco_next_q <= calc_nco;
          end
          // LOCKED waits for guard centering to settle on a clean profile,
          // unless firmware has stopped guard centering with r_k at zero
          settled_q <= (calc_prof_seen && !calc_guard_far) || (gains_q.r_k == '0);
        end

        // Verdict, in the cycle after the detectors have taken the record
        verdict_q <= det_update_q;
        if (verdict_q && (state_q == ST_TRACK) && (locked == 3'b111) && settled_q) begin
          state_q   <= ST_LOCKED;
          ev_lock_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Controller datapath
  // ---------------------------------------------------------------------------
  jcs_loop_calc u_calc (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (calc_start),
      .clear      (calc_clear),
      .timing_en  (symbol_ok && err_terr_ok_q),
      .carrier_en (symbol_ok && carrier_ok),
      .carrier_fit(cerr_abs_q <= ANG_W'(cfg.cfg.lock.cerr_thr)),
      .landing    (carrier_skip),
      .hold       (hold_q != '0),
      .busy       (calc_busy),
      .done       (calc_done),
      .mode       (mode_q),
      .guard      (guard_q),
      .gains      (gains_q),
      .delay      (calc_start ? cfg.cfg.delay[pair_index(mode_q, guard_q)] : delay_q),
      .terr_thr   (cfg.cfg.lock.terr_thr),
      .symbol     (err_symbol_q),
      .terr       (err_terr_q),
      .cerr       (err_cerr_q),
      .prof_ok    (prof_ok_q),
      .prof_first (prof_first_q),
      .prof_last  (prof_last_q),
      .r_now      (r_q),
      .r_newest   (r_next_q),
      .rate_now   (rate_q),
      .nco_now    (nco_q),
      .applied_0  (applied_q[0]),
      .applied_1  (applied_q[1]),
      .moved_0    (moved_q[0]),
      .moved_1    (moved_q[1]),
      .moved_2    (moved_q[2]),
      .cmd_ok     (calc_cmd_ok),
      .shift      (calc_shift),
      .step       (calc_step),
      .r_next     (calc_r),
      .guard_far  (calc_guard_far),
      .prof_seen  (calc_prof_seen),
      .predicted  (calc_predicted),
      .jump       (calc_jump),
      .rate_ok    (calc_rate_ok),
      .rate_next  (calc_rate),
      .nco_ok     (calc_nco_ok),
      .nco_next   (calc_nco)
  );

  // ---------------------------------------------------------------------------
  // Verdict on each record, for the discontinuity flag of the symbols in flight
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_done_q   <= 1'b0;
      error_symbol_q <= '0;
      error_jump_q   <= 1'b0;
    end else begin
      error_done_q <= commit;
      if (commit) begin
        error_symbol_q <= err_symbol_q;
        error_jump_q   <= calc_jump;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ctl.state           = state_q;
  assign ctl.nco_corr        = nco_q;
  assign ctl.rate            = rate_q;
  assign ctl.cmd_valid       = cmd_valid_q;
  assign ctl.shift           = cmd_shift_q;
  assign ctl.step            = cmd_step_q;
  assign ctl.r               = r_q;
  assign ctl.sp_phase        = sp_phase_q;
  assign ctl.sp_phase_ok     = sp_phase_ok_q;
  assign ctl.timing_jump     = timing_jump_q;
  assign ctl.branch_good     = branch_good_q;
  assign ctl.primary         = primary_q ^ BRANCH_W'(grid_other_q);
  assign ctl.profile_symbols = span_q;
  assign ctl.error_done      = error_done_q;
  assign ctl.error_symbol    = error_symbol_q;
  assign ctl.error_jump      = error_jump_q;

  assign acq.reacquire       = reacquire_q;

  assign stat.state          = state_q;
  assign stat.lock_timing    = locked[0];
  assign stat.lock_carrier   = locked[1];
  assign stat.lock_pattern   = locked[2];
  assign stat.ev_lock        = ev_lock_q;
  assign stat.ev_unlock      = ev_unlock_q;
  assign stat.carrier_offset = nco_q;
  assign stat.timing_rate    = rate_q;
  assign stat.guard_offset   = r_q;

endmodule
