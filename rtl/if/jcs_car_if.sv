// =============================================================================
// jcs_car_if.sv : active carriers of one symbol, ascending index
// =============================================================================
interface jcs_car_if;
  import jcs_pkg::*;

  logic                        valid;
  logic                        sos;       // first carrier of the symbol
  logic                        eos;       // last carrier of the symbol
  logic [BRANCH_W-1:0]         branch;
  logic [CAR_W-1:0]            index;     // carrier 0 .. K-1
  logic signed [FFT_W-1:0]     i;
  logic signed [FFT_W-1:0]     q;
  logic [EXP_W-1:0]            exponent;  // block exponent of this symbol and branch
  desc_t                       desc;      // held for the whole symbol
  logic                        sp;        // scattered pilot
  logic                        sp_sign;   // pilot BPSK sign, 1 for negative
  logic                        cp;        // continual pilot

  modport src (
    output valid,
    output sos,
    output eos,
    output branch,
    output index,
    output i,
    output q,
    output exponent,
    output desc,
    output sp,
    output sp_sign,
    output cp
  );

  modport dst (
    input valid,
    input sos,
    input eos,
    input branch,
    input index,
    input i,
    input q,
    input exponent,
    input desc,
    input sp,
    input sp_sign,
    input cp
  );
endinterface
