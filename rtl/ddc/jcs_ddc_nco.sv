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

  logic [NCO_W-1:0] nominal;
  logic [NCO_W-1:0] nominal_next;
  logic [NCO_W-1:0] word;
  logic [NCO_W-1:0] accumulator;

  // ---------------------------------------------------------------------------
  // Frequency word
  // ---------------------------------------------------------------------------
  assign nominal_next = land ? if_word : nominal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal <= IF_RESET;
      word    <= IF_RESET;
    end else begin
      nominal <= nominal_next;
      if (update) begin
        word <= nominal_next + correction;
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
