// =============================================================================
// jcs_pilot_div.sv : serial restoring divider, one quotient bit per cycle
// =============================================================================
module jcs_pilot_div #(
    parameter int DW = 58,  // dividend
    parameter int VW = 38,  // divisor
    parameter int QW = 28   // quotient, dividend / divisor must stay below 2^QW
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start,
    input  logic [DW-1:0] dividend,
    input  logic [VW-1:0] divisor,
    output logic          done,
    output logic [QW-1:0] quotient,
    output logic          overflow
);

  localparam int R_W = VW + 1;
  localparam int HEAD_W = DW - QW;
  localparam int CMP_W = (HEAD_W > VW) ? HEAD_W : VW;
  localparam int STEP_W = $clog2(QW + 1);

  logic [    VW-1:0] remainder;
  logic [    QW-1:0] bits;
  logic [    VW-1:0] held_divisor;
  logic [STEP_W-1:0] steps;
  logic              running;
  logic [   R_W-1:0] trial;
  logic [   R_W-1:0] reduced;
  logic              fits;

  assign trial   = {remainder, bits[QW-1]};
  assign reduced = trial - R_W'(held_divisor);
  assign fits    = !reduced[R_W-1] || trial[R_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
      steps   <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        steps   <= STEP_W'(QW);
      end else if (running) begin
        steps <= steps - 1'b1;
        if (steps == STEP_W'(1)) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder    <= VW'(dividend[DW-1:QW]);
      bits         <= dividend[QW-1:0];
      held_divisor <= divisor;
      overflow     <= (CMP_W'(dividend[DW-1:QW]) >= CMP_W'(divisor));
    end else if (running) begin
      remainder <= fits ? reduced[VW-1:0] : trial[VW-1:0];
      bits      <= {bits[QW-2:0], fits};
    end
  end

  assign quotient = overflow ? '1 : bits;

endmodule
