// =============================================================================
// jcs_err_if.sv : per-symbol pilot measurements from jcs_pilot
// =============================================================================
interface jcs_err_if;
  import jcs_pkg::*;

  logic                        valid;       // pulse, one per symbol, branches in use averaged
  logic [SYM_W-1:0]            symbol;
  logic signed [TERR_W-1:0]    terr;        // window start minus set-point, Q11.12 samples
  logic                        terr_ok;
  logic signed [ANG_W-1:0]     cerr;        // continual-pilot phase change since the last symbol
  logic                        cerr_ok;
  logic [METRIC_W-1:0]         energy;      // pilot-pattern energy ratio, Q4.12
  logic signed [IOFF_W-1:0]    ioff;        // integer carrier offset found in FREQ
  logic                        ioff_ok;
  logic [1:0]                  phase;       // pattern phase found in PHASE
  logic                        phase_ok;
  logic                        prof_ok;     // delay profile scanned for this symbol
  logic signed [SHIFT_W-1:0]   prof_first;  // first significant path, samples from the reference
  logic signed [SHIFT_W-1:0]   prof_last;   // last significant path, samples from the reference
  logic [MAX_BRANCHES-1:0]     coherent;    // branch pilot coherence above its threshold

  modport src (
    output valid,
    output symbol,
    output terr,
    output terr_ok,
    output cerr,
    output cerr_ok,
    output energy,
    output ioff,
    output ioff_ok,
    output phase,
    output phase_ok,
    output prof_ok,
    output prof_first,
    output prof_last,
    output coherent
  );

  modport dst (
    input valid,
    input symbol,
    input terr,
    input terr_ok,
    input cerr,
    input cerr_ok,
    input energy,
    input ioff,
    input ioff_ok,
    input phase,
    input phase_ok,
    input prof_ok,
    input prof_first,
    input prof_last,
    input coherent
  );
endinterface
