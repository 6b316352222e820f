// =============================================================================
// jcs_gate_ddc.sv : down-converter scope of the netlist for the testbench
// =============================================================================
module jcs_gate_ddc (
    input logic        in_valid,
    input logic        out_valid,
    input logic [15:0] mu,
    input logic [15:0] out_i,
    input logic [15:0] out_q
);

  jcs_gate_farrow u_farrow (
      .in_valid (in_valid),
      .out_valid(out_valid),
      .mu       (mu),
      .out_i    (out_i),
      .out_q    (out_q)
  );

endmodule
