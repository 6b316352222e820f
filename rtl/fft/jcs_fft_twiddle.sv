// =============================================================================
// jcs_fft_twiddle.sv : twiddle factor from the quarter-wave table
// =============================================================================
module jcs_fft_twiddle
  import jcs_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    valid,
    input  logic        [     11:0] angle,    // 2*pi/8192 per LSB, 0 .. 4095
    input  logic                    inverse,
    output logic signed [FFT_W-1:0] w_re,
    output logic signed [FFT_W-1:0] w_im
);

  localparam int VALUE_W = 17;

  logic [VALUE_W-1:0] cos_value;
  logic [VALUE_W-1:0] sin_value;
  logic               second_quarter;
  logic               inverse_q;

  jcs_fft_twiddle_rom u_rom (
      .clk      (clk),
      .en       (valid),
      .addr     (angle[10:0]),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_quarter <= 1'b0;
      inverse_q      <= 1'b0;
    end else if (valid) begin
      second_quarter <= angle[11];
      inverse_q      <= inverse;
    end
  end

  // Quarter mapping, e^-j(pi/2 + phi) = -sin(phi) - j cos(phi)
  logic signed [FFT_W-1:0] cos_signed;
  logic signed [FFT_W-1:0] sin_signed;
  logic signed [FFT_W-1:0] re_next;
  logic signed [FFT_W-1:0] im_forward;

  assign cos_signed = FFT_W'(signed'({1'b0, cos_value}));
  assign sin_signed = FFT_W'(signed'({1'b0, sin_value}));
  assign re_next    = second_quarter ? -sin_signed : cos_signed;
  assign im_forward = second_quarter ? -cos_signed : -sin_signed;

  always_ff @(posedge clk) begin
    w_re <= re_next;
    w_im <= inverse_q ? -im_forward : im_forward;
  end

endmodule
