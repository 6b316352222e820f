// =============================================================================
// jcs_pilot_delay.sv : fixed delay line with a reset valid bit
// =============================================================================
module jcs_pilot_delay #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic [DEPTH-1:0] valid_pipe;
  logic [WIDTH-1:0] data_pipe  [DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= (valid_pipe << 1) | DEPTH'(in_valid);
    end
  end

  always_ff @(posedge clk) begin
    data_pipe[0] <= in_data;
    for (int stage = 1; stage < DEPTH; stage++) begin
      data_pipe[stage] <= data_pipe[stage-1];
    end
  end

  assign out_valid = valid_pipe[DEPTH-1];
  assign out_data  = data_pipe[DEPTH-1];

endmodule
