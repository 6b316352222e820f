// =============================================================================
// jcs_fft_pkg.sv : FFT engine constants, buffer mapping and rounding
// =============================================================================
package jcs_fft_pkg;
  import jcs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int ADDR_W = 13;  // word address in a buffer, N <= 8192
  localparam int ROW_W = 11;  // word address in a bank
  localparam int BANKS = 4;
  localparam int WORD_W = 2 * FFT_W;
  localparam int ANGLE_W = 12;  // twiddle angle, 2*pi/8192 per LSB
  localparam int STAGE_W = 4;
  localparam int SCALE_W = 2;  // scaling of one stage, 0 .. 2 bits
  localparam int EXPACC_W = 6;

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  localparam logic [1:0] OWN_FREE = 2'd0;
  localparam logic [1:0] OWN_COLLECT = 2'd1;
  localparam logic [1:0] OWN_FULL = 2'd2;
  localparam logic [1:0] OWN_ENGINE = 2'd3;

  // ---------------------------------------------------------------------------
  // Engine operations
  // ---------------------------------------------------------------------------
  localparam logic [1:0] OP_BFLY = 2'd0;
  localparam logic [1:0] OP_CAR = 2'd1;  // carrier read-out
  localparam logic [1:0] OP_PROF = 2'd2;  // delay profile read-out

  // ---------------------------------------------------------------------------
  // Bank mapping
  // ---------------------------------------------------------------------------
  // The parity bit puts the two words of every butterfly in different banks,
  // because they differ in exactly one address bit.
  function automatic logic [1:0] bank_of(logic [ADDR_W-1:0] addr);
    return {addr[ADDR_W-1], ^addr};
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-2:1];
  endfunction

  function automatic logic [ADDR_W-1:0] bit_reverse(logic [ADDR_W-1:0] value, mode_e mode);
    logic [ADDR_W-1:0] reversed;
    for (int n = 0; n < ADDR_W; n++) begin
      reversed[n] = value[ADDR_W-1-n];
    end
    return reversed >> (2 - int'(mode));
  endfunction

  // Stage scaling from the peak of the stage input
  function automatic logic [SCALE_W-1:0] stage_shift(logic peak16, logic peak15);
    return peak16 ? 2'd2 : (peak15 ? 2'd1 : 2'd0);
  endfunction

endpackage
