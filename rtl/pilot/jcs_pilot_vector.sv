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

  // One adder for both signs: the subtrahend is inverted and the carry-in
  // rides below the least significant bit
  function automatic logic signed [XY_W-1:0] add_sub(logic signed [XY_W-1:0] a,
                                                     logic signed [XY_W-1:0] b, logic subtract);
    return XY_W'(({a, 1'b1} + {b ^ {XY_W{subtract}}, subtract}) >> 1);
  endfunction

  function automatic vec_t vector_step(vec_t v, int iteration);
    vec_t result;
    result.x = add_sub(v.x, v.y >>> iteration, v.y[XY_W-1]);
    result.y = add_sub(v.y, v.x >>> iteration, !v.y[XY_W-1]);
    if (!v.y[XY_W-1]) begin
      result.z = v.z + atan_step(iteration);
    end else begin
      result.z = v.z - atan_step(iteration);
    end
    return result;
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
  // The angle only collects the step angles, so the two steps of a stage
  // start from zero, where their angles are one of four constants, and the
  // stage adds that sum once.
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    vec_t start;
    vec_t second;

    assign start  = '{x: stage_vec[s].x, y: stage_vec[s].y, z: '0};
    assign second = vector_step(vector_step(start, 2 * s), 2 * s + 1);

    always_ff @(posedge clk) begin
      stage_vec[s+1].x <= second.x;
      stage_vec[s+1].y <= second.y;
      stage_vec[s+1].z <= stage_vec[s].z + second.z;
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
