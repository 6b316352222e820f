// =============================================================================
// jcs_win_if.sv : FFT windows and descriptors from jcs_acq
// =============================================================================
interface jcs_win_if;
  import jcs_pkg::*;

  logic                        valid;
  logic [BRANCH_W-1:0]         branch;
  logic [BIN_W-1:0]            index;   // sample index in the window
  logic                        first;   // index 0, desc valid
  logic                        last;    // index N-1
  logic signed [SMP_W-1:0]     i;
  logic signed [SMP_W-1:0]     q;
  desc_t                       desc;    // held for the whole window
  logic [MAX_BRANCHES-1:0]     abort;   // pulse, discard the partial window of a branch

  modport src (
    output valid,
    output branch,
    output index,
    output first,
    output last,
    output i,
    output q,
    output desc,
    output abort
  );

  modport dst (
    input valid,
    input branch,
    input index,
    input first,
    input last,
    input i,
    input q,
    input desc,
    input abort
  );
endinterface
