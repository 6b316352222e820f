// =============================================================================
// jcs_ctl_if.sv : loop corrections and synchronization state from jcs_loop
// =============================================================================
interface jcs_ctl_if;
  import jcs_pkg::*;

  sync_state_e                 state;
  logic signed [NCO_W-1:0]     nco_corr;    // carrier correction, added to the IF word
  logic signed [RATE_W-1:0]    rate;        // Farrow rate offset
  logic                        cmd_valid;   // shift and step wait for the next boundary
  logic signed [SHIFT_W-1:0]   shift;       // integer window shift command
  logic signed [STEP_W-1:0]    step;        // Farrow phase step command
  logic signed [TERR_W-1:0]    r;           // guard-centering offset, for theta_r
  logic [1:0]                  sp_phase;    // scattered-pilot pattern phase
  logic                        sp_phase_ok;
  logic                        timing_jump;  // with cmd_valid, the command answers a jump of the error
  logic [MAX_BRANCHES-1:0]     branch_good;  // branch usable for synchronization
  logic [BRANCH_W-1:0]         primary;      // branch taken first where one must be
  logic [1:0]                  profile_symbols;  // newest symbols in the grid transfer, 0 for the whole store
  logic                        error_done;   // pulse, the error record of error_symbol was taken
  logic [SYM_W-1:0]            error_symbol;
  logic                        error_jump;   // with error_done, that record's error jumped

  modport loop (
    output state,
    output nco_corr,
    output rate,
    output cmd_valid,
    output shift,
    output step,
    output r,
    output sp_phase,
    output sp_phase_ok,
    output timing_jump,
    output branch_good,
    output primary,
    output profile_symbols,
    output error_done,
    output error_symbol,
    output error_jump
  );

  modport unit (
    input state,
    input nco_corr,
    input rate,
    input cmd_valid,
    input shift,
    input step,
    input r,
    input sp_phase,
    input sp_phase_ok,
    input timing_jump,
    input branch_good,
    input primary,
    input profile_symbols,
    input error_done,
    input error_symbol,
    input error_jump
  );
endinterface
