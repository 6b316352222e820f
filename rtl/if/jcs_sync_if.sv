// =============================================================================
// jcs_sync_if.sv : symbol boundary and window timeline from jcs_acq
// =============================================================================
interface jcs_sync_if;
  import jcs_pkg::*;

  logic                        running;        // window generator started
  logic                        collecting;     // a window is being collected
  logic                        boundary;       // pulse, end of a window
  logic [SYM_W-1:0]            symbol;         // number of the window that ended
  mode_e                       mode;
  guard_e                      guard;
  logic signed [SHIFT_W-1:0]   shift_applied;  // valid with boundary
  logic signed [STEP_W-1:0]    step_applied;   // valid with boundary
  logic [ACC_W-1:0]            acc;            // A(n) of the next window, valid with boundary

  modport src (
    output running,
    output collecting,
    output boundary,
    output symbol,
    output mode,
    output guard,
    output shift_applied,
    output step_applied,
    output acc
  );

  modport dst (
    input running,
    input collecting,
    input boundary,
    input symbol,
    input mode,
    input guard,
    input shift_applied,
    input step_applied,
    input acc
  );
endinterface
