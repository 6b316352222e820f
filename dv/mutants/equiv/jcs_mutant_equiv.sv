// =============================================================================
// jcs_mutant_equiv.sv : mutated expressions beside their originals
// =============================================================================
// Each pair copies one line of the mutant table with the widths of its RTL.

// M20, jcs_loop: rounded halving of the rate drift, MIX_W = 30, MOVED_W = 26
module m20_orig (
  input  logic signed [29:0] book_half_q,
  output logic signed [25:0] book_drift
);
  assign book_drift = 26'((book_half_q + 30'(1)) >>> 1);
endmodule

module m20_mut (
  input  logic signed [29:0] book_half_q,
  output logic signed [25:0] book_drift
);
  assign book_drift = 26'((book_half_q + 30'(1)) >> 1);
endmodule

// M29, jcs_csr: byte-lane mask of a write, STRB_W = 4
module m29_orig (
  input  logic [ 3:0] pstrb,
  output logic [31:0] lane_mask
);
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      lane_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end
endmodule

module m29_mut (
  input  logic [ 3:0] pstrb,
  output logic [31:0] lane_mask
);
  always_comb begin
    for (int lane = 0; lane <= 4; lane++) begin
      lane_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end
endmodule
