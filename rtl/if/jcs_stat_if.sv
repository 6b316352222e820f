// =============================================================================
// jcs_stat_if.sv : status levels and event pulses into jcs_csr
// =============================================================================
interface jcs_stat_if;
  import jcs_pkg::*;

  // jcs_loop
  sync_state_e                 state;
  logic                        lock_timing;
  logic                        lock_carrier;
  logic                        lock_pattern;
  logic                        ev_lock;
  logic                        ev_unlock;
  logic signed [NCO_W-1:0]     carrier_offset;
  logic signed [RATE_W-1:0]    timing_rate;
  logic signed [TERR_W-1:0]    guard_offset;

  // jcs_acq
  mode_e                       mode;
  guard_e                      guard;
  logic                        pair_valid;
  logic [ACC_W-1:0]            window_offset;
  logic [MAX_BRANCHES-1:0]     branch_active;
  logic [MAX_BRANCHES-1:0]     ev_branch_lost;
  logic                        ev_pair_change;
  logic                        ev_window;
  logic                        ev_window_cut;  // a window ended by an abort, counted as a drop

  // jcs_fft
  logic                        ev_overrun;

  // jcs_pilot
  logic                        ev_pass;  // first beat of a pass into jcs_eq

  // jcs_eq
  logic                        ev_symbol_out;
  logic                        ev_drop_unlocked;
  logic                        ev_drop_busy;
  logic                        ev_drop_flush;

  modport loop (
    output state,
    output lock_timing,
    output lock_carrier,
    output lock_pattern,
    output ev_lock,
    output ev_unlock,
    output carrier_offset,
    output timing_rate,
    output guard_offset
  );

  modport acq (
    output mode,
    output guard,
    output pair_valid,
    output window_offset,
    output branch_active,
    output ev_branch_lost,
    output ev_pair_change,
    output ev_window,
    output ev_window_cut
  );

  modport fft (
    output ev_overrun
  );

  modport pilot (
    output ev_pass
  );

  modport eq (
    output ev_symbol_out,
    output ev_drop_unlocked,
    output ev_drop_busy,
    output ev_drop_flush
  );

  modport csr (
    input state,
    input lock_timing,
    input lock_carrier,
    input lock_pattern,
    input ev_lock,
    input ev_unlock,
    input carrier_offset,
    input timing_rate,
    input guard_offset,
    input mode,
    input guard,
    input pair_valid,
    input window_offset,
    input branch_active,
    input ev_branch_lost,
    input ev_pair_change,
    input ev_window,
    input ev_window_cut,
    input ev_overrun,
    input ev_pass,
    input ev_symbol_out,
    input ev_drop_unlocked,
    input ev_drop_busy,
    input ev_drop_flush
  );
endinterface
