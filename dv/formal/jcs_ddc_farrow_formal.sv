// =============================================================================
// jcs_ddc_farrow_formal.sv : Farrow advance and output strobe proof
// =============================================================================
module jcs_ddc_farrow_formal
  import jcs_pkg::*;
#(
    parameter int IN_GAP  = 24,
    parameter int LATENCY = 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic                     in_valid,
    input logic                     trigger,
    input logic [              2:0] wait_count,
    input logic [              2:0] update,
    input logic                     out_valid,
    input logic signed [STEP_W+1:0] pending
);

  localparam int GAP_W = $clog2(IN_GAP + 1);
  localparam logic signed [STEP_W+1:0] PENDING_MAX = (STEP_W + 2)'(3 * 4096);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, 2 Fs input strobes at least IN_GAP apart
  // ---------------------------------------------------------------------------
  logic             started = 1'b0;
  logic [GAP_W-1:0] since_input = '0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (in_valid) begin
      since_input <= GAP_W'(1);
    end else if (since_input != '0 && since_input < GAP_W'(IN_GAP)) begin
      since_input <= since_input + 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (in_valid && since_input != '0) begin
      assume (since_input >= GAP_W'(IN_GAP));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference timeline of the harness
  // ---------------------------------------------------------------------------
  // Inputs consumed since the last trigger, and the triggers still in the
  // interpolation pipeline
  logic [        2:0] consumed;
  logic               triggered;
  logic [LATENCY-1:0] in_pipe;
  logic [  GAP_W-1:0] since_output;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      consumed     <= '0;
      triggered    <= 1'b0;
      in_pipe      <= '0;
      since_output <= '0;
    end else begin
      if (trigger) begin
        consumed  <= '0;
        triggered <= 1'b1;
      end else if (in_valid && consumed != 3'd7) begin
        consumed <= consumed + 1'b1;
      end
      in_pipe <= {in_pipe[LATENCY-2:0], trigger};
      if (out_valid) begin
        since_output <= GAP_W'(1);
      end else if (since_output != '0 && since_output < GAP_W'(IN_GAP)) begin
        since_output <= since_output + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // One to three input samples per output: a repeat, the nominal step or
      // a skip, never two of them at one output
      assert (update != '0 || (wait_count >= 3'd1 && wait_count <= 3'd4));
      assert (!(trigger && triggered) || (consumed >= 3'd0 && consumed <= 3'd2));

      // Every trigger leaves exactly one output strobe, LATENCY cycles later
      assert (out_valid == in_pipe[LATENCY-1]);

      // Output strobes never closer than the input cadence
      assert (!out_valid || since_output == '0 || since_output >= GAP_W'(IN_GAP));

      // Pending phase step within three samples
      assert (pending <= PENDING_MAX && pending >= -PENDING_MAX);
    end
  end

endmodule

bind jcs_ddc_farrow jcs_ddc_farrow_formal u_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .in_valid  (in_valid),
    .trigger   (trigger),
    .wait_count(wait_count),
    .update    (update),
    .out_valid (out_valid),
    .pending   (pending)
);
