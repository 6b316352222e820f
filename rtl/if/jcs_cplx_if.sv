// =============================================================================
// jcs_cplx_if.sv : indexed complex stream with handshake
// =============================================================================
interface jcs_cplx_if;
  import jcs_pkg::*;

  logic                        valid;
  logic                        ready;
  logic [BIN_W-1:0]            index;
  logic                        last;
  logic signed [FFT_W-1:0]     i;
  logic signed [FFT_W-1:0]     q;
  logic [EXP_W-1:0]            exponent;

  modport src (
    output valid,
    input  ready,
    output index,
    output last,
    output i,
    output q,
    output exponent
  );

  modport dst (
    input  valid,
    output ready,
    input  index,
    input  last,
    input  i,
    input  q,
    input  exponent
  );
endinterface
