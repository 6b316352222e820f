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
    output branch_good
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
    input branch_good
  );
endinterface
