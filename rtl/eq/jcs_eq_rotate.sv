// =============================================================================
// jcs_eq_rotate.sv : CORDIC rotation of stored pilot values
// =============================================================================
module jcs_eq_rotate #(
    parameter  int TAG_W  = 1,
    localparam int HEXP_W = 6,
    localparam int HM_W   = 16,
    localparam int TURN_W = 20
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                     in_valid,
    input logic        [ TAG_W-1:0] in_tag,
    input logic signed [  HM_W-1:0] in_i,
    input logic signed [  HM_W-1:0] in_q,
    input logic        [HEXP_W-1:0] in_exponent,
    input logic        [TURN_W-1:0] in_turn,

    output logic                     out_valid,
    output logic        [ TAG_W-1:0] out_tag,
    output logic signed [  HM_W-1:0] out_i,
    output logic signed [  HM_W-1:0] out_q,
    output logic        [HEXP_W-1:0] out_exponent,
    output logic                     busy
);

  // verilog_format: off
  localparam int ITERATIONS = 16;
  localparam int PER_STAGE  = 2;
  localparam int STEPS      = ITERATIONS / PER_STAGE;
  localparam int STAGES     = STEPS + 2;
  localparam int FRAC       = 3;                 // guard bits below the mantissa LSB
  localparam int X_W        = HM_W + 2 + FRAC;   // gain 1.65 times sqrt(2) of headroom
  localparam int Z_W        = 24;                // angle, 2^-22 turn
  localparam int GAIN_W     = 17;
  localparam int PROD_W     = HM_W + 2 + GAIN_W;
  // verilog_format: on

  // atan(2^-i) in 2^-22 turn
  localparam logic [Z_W-1:0] ATAN[ITERATIONS] = '{
      24'd524288,
      24'd309505,
      24'd163534,
      24'd83012,
      24'd41667,
      24'd20854,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20
  };

  // round(2^16 / 1.6467602), the inverse CORDIC gain
  localparam logic [GAIN_W-1:0] INV_GAIN = 17'd39797;

  typedef logic signed [X_W-1:0] vec_t;
  typedef logic signed [Z_W-1:0] ang_t;

  logic [STAGES-1:0] stage_valid;
  logic [ TAG_W-1:0] stage_tag     [STAGES];
  logic [HEXP_W-1:0] stage_exponent[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      out_valid   <= stage_valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0]      <= in_tag;
    stage_exponent[0] <= in_exponent;
    for (int s = 1; s < STAGES; s++) begin
      stage_tag[s]      <= stage_tag[s-1];
      stage_exponent[s] <= stage_exponent[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter turns, residual within +-1/8 turn
  // ---------------------------------------------------------------------------
  logic [       1:0] quadrant;
  logic [TURN_W-1:0] residual;
  vec_t              wide_i;
  vec_t              wide_q;
  vec_t              x0;
  vec_t              y0;
  ang_t              z0;

  assign quadrant = in_turn[TURN_W-1-:2] + 2'(in_turn[TURN_W-3]);
  assign residual = in_turn - {quadrant, (TURN_W - 2)'(0)};
  assign wide_i   = vec_t'(in_i) <<< FRAC;
  assign wide_q   = vec_t'(in_q) <<< FRAC;

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        x0 <= wide_i;
        y0 <= wide_q;
      end
      2'd1: begin
        x0 <= -wide_q;
        y0 <= wide_i;
      end
      2'd2: begin
        x0 <= -wide_i;
        y0 <= -wide_q;
      end
      default: begin
        x0 <= wide_q;
        y0 <= -wide_i;
      end
    endcase
    z0 <= ang_t'($signed(residual)) <<< (Z_W - 2 - TURN_W);
  end

  // ---------------------------------------------------------------------------
  // Iterations, two per stage
  // ---------------------------------------------------------------------------
  vec_t x[STEPS+1];
  vec_t y[STEPS+1];
  ang_t z[STEPS+1];

  assign x[0] = x0;
  assign y[0] = y0;
  assign z[0] = z0;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    vec_t x_mid;
    vec_t y_mid;
    ang_t z_mid;
    vec_t x_end;
    vec_t y_end;
    ang_t z_end;

    localparam int FIRST = step * PER_STAGE;

    always_comb begin
      if (!z[step][Z_W-1]) begin
        x_mid = x[step] - (y[step] >>> FIRST);
        y_mid = y[step] + (x[step] >>> FIRST);
        z_mid = z[step] - ang_t'(ATAN[FIRST]);
      end else begin
        x_mid = x[step] + (y[step] >>> FIRST);
        y_mid = y[step] - (x[step] >>> FIRST);
        z_mid = z[step] + ang_t'(ATAN[FIRST]);
      end
      if (!z_mid[Z_W-1]) begin
        x_end = x_mid - (y_mid >>> (FIRST + 1));
        y_end = y_mid + (x_mid >>> (FIRST + 1));
        z_end = z_mid - ang_t'(ATAN[FIRST+1]);
      end else begin
        x_end = x_mid + (y_mid >>> (FIRST + 1));
        y_end = y_mid - (x_mid >>> (FIRST + 1));
        z_end = z_mid + ang_t'(ATAN[FIRST+1]);
      end
    end

    always_ff @(posedge clk) begin
      x[step+1] <= x_end;
      y[step+1] <= y_end;
      z[step+1] <= z_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain, rounding and renormalization
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] product_i;
  logic signed [PROD_W-1:0] product_q;
  logic signed [  HM_W+1:0] rounded_i;
  logic signed [  HM_W+1:0] rounded_q;
  logic                     overflow;

  logic signed [  HM_W+1:0] final_i;
  logic signed [  HM_W+1:0] final_q;

  assign final_i = (HM_W + 2)'(x[STEPS] >>> FRAC);
  assign final_q = (HM_W + 2)'(y[STEPS] >>> FRAC);

  always_ff @(posedge clk) begin
    product_i <= final_i * $signed({1'b0, INV_GAIN});
    product_q <= final_q * $signed({1'b0, INV_GAIN});
  end

  assign rounded_i = (HM_W + 2)'((product_i + PROD_W'(1 << 15)) >>> 16);
  assign rounded_q = (HM_W + 2)'((product_q + PROD_W'(1 << 15)) >>> 16);
  assign overflow  = (rounded_i > (HM_W + 2)'(2 ** (HM_W - 1) - 1))
                  || (rounded_i < -(HM_W + 2)'(2 ** (HM_W - 1)))
                  || (rounded_q > (HM_W + 2)'(2 ** (HM_W - 1) - 1))
                  || (rounded_q < -(HM_W + 2)'(2 ** (HM_W - 1)));

  // A rotated part can exceed 16 bits by up to sqrt(2), so the mantissa is
  // halved and the exponent raised instead of saturating.
  always_ff @(posedge clk) begin
    if (overflow) begin
      out_i        <= HM_W'(rounded_i >>> 1);
      out_q        <= HM_W'(rounded_q >>> 1);
      out_exponent <= stage_exponent[STAGES-1] + 1'b1;
    end else begin
      out_i        <= HM_W'(rounded_i);
      out_q        <= HM_W'(rounded_q);
      out_exponent <= stage_exponent[STAGES-1];
    end
    out_tag <= stage_tag[STAGES-1];
  end

  assign busy = (|stage_valid) || out_valid;

endmodule
