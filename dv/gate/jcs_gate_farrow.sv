// =============================================================================
// jcs_gate_farrow.sv : Farrow signals of the netlist for the testbench
// =============================================================================
module jcs_gate_farrow (
    input logic        in_valid,
    input logic        out_valid,
    input logic [15:0] mu,
    input logic [15:0] out_i,
    input logic [15:0] out_q
);
endmodule
