// =============================================================================
// jcs_ddc_nco.sv : 32-bit NCO phase accumulator at 8 Fs
// =============================================================================
module jcs_ddc_nco
  import jcs_pkg::*;
#(
    parameter logic [NCO_W-1:0] IF_RESET = 32'h3000_0000
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    restart,
    input  logic                    land,
    input  logic        [NCO_W-1:0] if_word,
    input  logic signed [NCO_W-1:0] correction,
    input  logic                    update,
    input  logic                    sample,
    output logic                    phase_valid,
    output logic        [NCO_W-1:0] phase
);

  logic                    land_q;
  logic                    update_q;
  logic        [NCO_W-1:0] if_word_q;
  logic signed [NCO_W-1:0] correction_q;
  logic        [NCO_W-1:0] nominal;
  logic        [NCO_W-1:0] nominal_next;
  logic        [NCO_W-1:0] word;
  logic        [NCO_W-1:0] accumulator;

  // ---------------------------------------------------------------------------
  // Frequency word
  // ---------------------------------------------------------------------------
  // All four word inputs are registered together, so that no input port
  // reaches the 32-bit adder and a landing stays in step with its update. The
  // word therefore takes effect one cycle later than its inputs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q   <= 1'b0;
      update_q <= 1'b0;
    end else begin
      land_q   <= land;
      update_q <= update;
    end
  end

  always_ff @(posedge clk) begin
    if_word_q    <= if_word;
    correction_q <= correction;
  end

  assign nominal_next = land_q ? if_word_q : nominal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal <= IF_RESET;
      word    <= IF_RESET;
    end else begin
      nominal <= nominal_next;
      if (update_q) begin
        word <= nominal_next + correction_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      accumulator <= '0;
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= sample;
      if (sample) begin
        accumulator <= accumulator + word;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample) begin
      phase <= accumulator;
    end
  end

endmodule
