// =============================================================================
// jcs_ddc_mixer.sv : complex mixer with one shared multiplier
// =============================================================================
module jcs_ddc_mixer
  import jcs_pkg::*;
  import jcs_ddc_coef_pkg::*;
#(
    parameter int DATA_W = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     restart,
    input  logic                     in_valid,
    input  logic signed [ ADC_W-1:0] in_data,
    input  logic        [ NCO_W-1:0] in_phase,
    output logic                     out_valid,
    output logic signed [DATA_W-1:0] out_i,
    output logic signed [DATA_W-1:0] out_q
);

  localparam int ADDR_W = SINE_ADDR_W + 2;
  localparam int TRIG_W = SINE_W + 1;
  localparam int PROD_W = ADC_W + TRIG_W;
  localparam int SHIFT = PROD_W - DATA_W - 1;

  // cos(x) and -sin(x) are sin(x) a quarter and a half turn on
  localparam logic [ADDR_W-1:0] COS_OFFSET = ADDR_W'(1) << SINE_ADDR_W;
  localparam logic [ADDR_W-1:0] NEGSIN_OFFSET = ADDR_W'(2) << SINE_ADDR_W;
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) <<< (SHIFT - 1);

  // Every sample takes two slots, I then Q, through one table and multiplier
  logic                          issue_i;
  logic                          issue_q;
  logic        [            4:0] valid;
  logic        [            4:0] slot_q;

  logic        [     ADDR_W-1:0] base;
  logic signed [      ADC_W-1:0] sample;
  logic        [     ADDR_W-1:0] address;
  logic signed [      ADC_W-1:0] sample_1;
  logic        [SINE_ADDR_W-1:0] index;
  logic                          negate_2;
  logic signed [      ADC_W-1:0] sample_2;
  logic        [     SINE_W-1:0] part      [4];
  logic        [     SINE_W-1:0] magnitude;
  logic                          negate_3;
  logic signed [      ADC_W-1:0] sample_3;
  logic signed [     TRIG_W-1:0] trig;
  logic signed [      ADC_W-1:0] sample_4;
  logic signed [     PROD_W-1:0] product;
  logic signed [     DATA_W-1:0] rounded;
  logic signed [     DATA_W-1:0] held_i;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      issue_i <= 1'b0;
      issue_q <= 1'b0;
      valid   <= '0;
      slot_q  <= '0;
    end else begin
      issue_i <= in_valid;
      issue_q <= issue_i;
      valid   <= {valid[3:0], issue_i || issue_q};
      slot_q  <= {slot_q[3:0], issue_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Table address, quadrant and lookup
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (in_valid) begin
      base   <= ADDR_W'(in_phase >> (NCO_W - ADDR_W));
      sample <= in_data;
    end

    address <= base + (issue_q ? NEGSIN_OFFSET : COS_OFFSET);
    sample_1 <= sample;

    index <= address[SINE_ADDR_W] ? ~address[SINE_ADDR_W-1:0] : address[SINE_ADDR_W-1:0];
    negate_2 <= address[ADDR_W-1];
    sample_2 <= sample_1;

    magnitude <= part[index[SINE_ADDR_W-1-:2]];
    negate_3 <= negate_2;
    sample_3 <= sample_2;

    trig <= negate_3 ? -TRIG_W'(signed'({1'b0, magnitude})) : TRIG_W'(signed'({1'b0, magnitude}));
    sample_4 <= sample_3;

    product <= sample_4 * trig;
  end

  always_comb begin
    part[0] = SINE_TABLE_0[index[SINE_PART_W-1:0]];
    part[1] = SINE_TABLE_1[index[SINE_PART_W-1:0]];
    part[2] = SINE_TABLE_2[index[SINE_PART_W-1:0]];
    part[3] = SINE_TABLE_3[index[SINE_PART_W-1:0]];
  end

  // ---------------------------------------------------------------------------
  // Rounding and output
  // ---------------------------------------------------------------------------
  // The largest product, 2048 * 32767, still fits DATA_W bits after rounding.
  assign rounded = DATA_W'((product + ROUND) >>> SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid[4] && slot_q[4];
    end
  end

  always_ff @(posedge clk) begin
    if (valid[4] && !slot_q[4]) begin
      held_i <= rounded;
    end
    if (valid[4] && slot_q[4]) begin
      out_i <= held_i;
      out_q <= rounded;
    end
  end

endmodule
