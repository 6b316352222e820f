// =============================================================================
// jcs_pilot_vector.sv : pipelined CORDIC vectoring, angle and magnitude
// =============================================================================
module jcs_pilot_vector
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter  int TAG_W  = 1,
    localparam int STAGES = VEC_ITER / 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [FFT_W-1:0] in_i,
    input  logic signed [FFT_W-1:0] in_q,
    input  logic        [TAG_W-1:0] in_tag,
    output logic                    out_valid,
    output logic        [ANG_W-1:0] out_angle,
    output logic        [MAG_W-1:0] out_mag,
    output logic        [TAG_W-1:0] out_tag
);

  localparam int FRAC = 4;
  localparam int NORM_W = $clog2(FFT_W);
  localparam int XY_W = FFT_W + 2 + FRAC;

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic [Z_W-1:0]         z;
  } vec_t;

  // The angle only collects the step angles, so each stage adds the sum of
  // its two steps, one of four constants, with a single adder
  function automatic vec_t vector_step(vec_t v, int iteration);
    vec_t result;
    result.z = v.z;
    if (!v.y[XY_W-1]) begin
      result.x = v.x + (v.y >>> iteration);
      result.y = v.y - (v.x >>> iteration);
    end else begin
      result.x = v.x - (v.y >>> iteration);
      result.y = v.y + (v.x >>> iteration);
    end
    return result;
  endfunction

  function automatic logic [Z_W-1:0] pair_angle(logic first_negative, logic second_negative,
                                                int iteration);
    case ({
      first_negative, second_negative
    })
      2'b00:   return atan_step(iteration) + atan_step(iteration + 1);
      2'b01:   return atan_step(iteration) - atan_step(iteration + 1);
      2'b10:   return atan_step(iteration + 1) - atan_step(iteration);
      default: return Z_W'(0) - atan_step(iteration) - atan_step(iteration + 1);
    endcase
  endfunction

  vec_t                     stage_vec   [STAGES+1];
  logic        [STAGES+2:0] stage_valid;
  logic        [ TAG_W-1:0] stage_tag   [STAGES+2];
  logic        [NORM_W-1:0] stage_norm  [STAGES+2];

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // Small vectors are shifted up first, so the angle keeps its precision at
  // every amplitude. The magnitude is shifted back at the output.
  logic        [ FFT_W-1:0] abs_i;
  logic        [ FFT_W-1:0] abs_q;
  logic        [ FFT_W-1:0] span;
  logic        [NORM_W-1:0] norm;
  logic signed [ FFT_W-1:0] norm_i;
  logic signed [ FFT_W-1:0] norm_q;

  assign abs_i = in_i[FFT_W-1] ? FFT_W'(-in_i) : FFT_W'(in_i);
  assign abs_q = in_q[FFT_W-1] ? FFT_W'(-in_q) : FFT_W'(in_q);
  assign span  = abs_i | abs_q;

  always_comb begin
    norm = NORM_W'(FFT_W - 2);
    for (int bit_index = 0; bit_index < FFT_W - 1; bit_index++) begin
      if (span[bit_index]) begin
        norm = NORM_W'(FFT_W - 2 - bit_index);
      end
    end
    if (span[FFT_W-1]) begin
      norm = '0;
    end
  end

  always_ff @(posedge clk) begin
    norm_i        <= in_i <<< norm;
    norm_q        <= in_q <<< norm;
    stage_norm[0] <= norm;
    stage_tag[0]  <= in_tag;
  end

  // ---------------------------------------------------------------------------
  // Right half-plane
  // ---------------------------------------------------------------------------
  logic signed [XY_W-1:0] in_x;
  logic signed [XY_W-1:0] in_y;

  assign in_x = XY_W'(norm_i) <<< FRAC;
  assign in_y = XY_W'(norm_q) <<< FRAC;

  always_ff @(posedge clk) begin
    if (in_x[XY_W-1]) begin
      stage_vec[0].x <= -in_x;
      stage_vec[0].y <= -in_y;
      stage_vec[0].z <= Z_W'(1) << (Z_W - 1);
    end else begin
      stage_vec[0].x <= in_x;
      stage_vec[0].y <= in_y;
      stage_vec[0].z <= '0;
    end
    stage_tag[1]  <= stage_tag[0];
    stage_norm[1] <= stage_norm[0];
  end

  // ---------------------------------------------------------------------------
  // Two iterations per stage
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    vec_t first;
    vec_t second;

    assign first  = vector_step(stage_vec[s], 2 * s);
    assign second = vector_step(first, 2 * s + 1);

    always_ff @(posedge clk) begin
      stage_vec[s+1].x <= second.x;
      stage_vec[s+1].y <= second.y;
      stage_vec[s+1].z <= second.z + pair_angle(stage_vec[s].y[XY_W-1], first.y[XY_W-1], 2 * s);
      stage_tag[s+2]   <= stage_tag[s+1];
      stage_norm[s+2]  <= stage_norm[s+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES+1:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding
  // ---------------------------------------------------------------------------
  logic [ Z_W-1:0] angle_round;
  logic [XY_W-1:0] mag_round;

  assign angle_round = stage_vec[STAGES].z + Z_W'(1 << (ZG_BITS - 1));
  assign mag_round   = (stage_vec[STAGES].x + (XY_W'(1) << (FRAC - 1 + int'(stage_norm[STAGES+1]))))
                       >> (FRAC + int'(stage_norm[STAGES+1]));

  always_ff @(posedge clk) begin
    out_angle <= angle_round[Z_W-1:ZG_BITS];
    out_mag   <= MAG_W'(mag_round);
    out_tag   <= stage_tag[STAGES+1];
  end

  assign out_valid = stage_valid[STAGES+2];

endmodule
