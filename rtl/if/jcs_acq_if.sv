// =============================================================================
// jcs_acq_if.sv : acquisition results to jcs_loop and its requests
// =============================================================================
interface jcs_acq_if;
  import jcs_pkg::*;

  logic                        confirmed;  // pulse, a pair confirmed, windows started
  logic                        change;     // pulse, another pair confirmed while running
  logic                        dropout;    // pulse, no branch left in use, run ended
  mode_e                       mode;
  guard_e                      guard;
  logic signed [NCO_W-1:0]     frac_word;  // fractional carrier offset as an NCO word
  logic [METRIC_W-1:0]         metric;     // normalized peak, Q0.16
  logic                        reacquire;  // pulse from jcs_loop, stop windows and search
  logic                        pulse_valid;  // pulse, extent of a pulse of the running pair
  logic [BIN_W-1:0]            pulse_lead;   // samples above threshold before the pulse peak
  logic [BIN_W-1:0]            pulse_trail;  // samples above threshold after the pulse peak
  logic [BRANCH_W-1:0]         peak_branch;  // with confirmed or change, branch of larger correlation energy

  modport acq (
    output confirmed,
    output change,
    output dropout,
    output mode,
    output guard,
    output frac_word,
    output metric,
    output pulse_valid,
    output pulse_lead,
    output pulse_trail,
    output peak_branch,
    input  reacquire
  );

  modport loop (
    input  confirmed,
    input  change,
    input  dropout,
    input  mode,
    input  guard,
    input  frac_word,
    input  metric,
    input  pulse_valid,
    input  pulse_lead,
    input  pulse_trail,
    input  peak_branch,
    output reacquire
  );
endinterface
