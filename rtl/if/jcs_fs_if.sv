// =============================================================================
// jcs_fs_if.sv : Fs samples and branch health from one jcs_ddc
// =============================================================================
interface jcs_fs_if;
  import jcs_pkg::*;

  logic                    valid;   // one sample on the corrected timeline
  logic signed [SMP_W-1:0] i;
  logic signed [SMP_W-1:0] q;
  logic                    active;  // ADC strobes on cadence
  logic                    lost;    // pulse, branch declared lost

  modport src (
    output valid,
    output i,
    output q,
    output active,
    output lost
  );

  modport dst (
    input valid,
    input i,
    input q,
    input active,
    input lost
  );
endinterface
