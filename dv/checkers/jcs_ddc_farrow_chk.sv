// =============================================================================
// jcs_ddc_farrow_chk.sv : Farrow advance and strobe spacing
// =============================================================================
module jcs_ddc_farrow_chk
  import jcs_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic                     in_valid,
    input logic                     trigger,
    input logic                     out_valid,
    input logic signed [STEP_W+1:0] pending
);

  localparam int IN_GAP = 24;
  localparam int LATENCY = 11;
  localparam int PENDING_MAX = 3 * 4096;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || restart);

  // ---------------------------------------------------------------------------
  // Inputs since the last trigger, triggers in flight
  // ---------------------------------------------------------------------------
  logic [        2:0] consumed;
  logic               triggered;
  logic [LATENCY-1:0] in_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      consumed  <= '0;
      triggered <= 1'b0;
      in_pipe   <= '0;
    end else begin
      if (trigger) begin
        consumed  <= '0;
        triggered <= 1'b1;
      end else if (in_valid && consumed != 3'd7) begin
        consumed <= consumed + 1'b1;
      end
      in_pipe <= {in_pipe[LATENCY-2:0], trigger};
    end
  end

  // ---------------------------------------------------------------------------
  // Assumption of the proof, checked here
  // ---------------------------------------------------------------------------
  a_input_gap :
  assert property (in_valid |=> !in_valid [* (IN_GAP - 1)])
  else $error("jcs_ddc_farrow: 2 Fs inputs closer than %0d cycles", IN_GAP);

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_advance :
  assert property (trigger && triggered |-> consumed <= 3'd2)
  else $error("jcs_ddc_farrow: output advanced by %0d input samples", consumed + 1);

  a_one_output :
  assert property (out_valid == in_pipe[LATENCY-1])
  else $error("jcs_ddc_farrow: output strobe without its trigger, or a trigger lost");

  a_output_gap :
  assert property (out_valid |=> !out_valid [* (IN_GAP - 1)])
  else $error("jcs_ddc_farrow: output strobes closer than %0d cycles", IN_GAP);

  a_pending :
  assert property (pending <= PENDING_MAX && pending >= -PENDING_MAX)
  else $error("jcs_ddc_farrow: pending phase step out of range");

endmodule

bind jcs_ddc_farrow jcs_ddc_farrow_chk u_farrow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .restart  (restart),
    .in_valid (in_valid),
    .trigger  (trigger),
    .out_valid(out_valid),
    .pending  (pending)
);
