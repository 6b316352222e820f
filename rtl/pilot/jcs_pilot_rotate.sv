// =============================================================================
// jcs_pilot_rotate.sv : pipelined CORDIC rotation with gain correction
// =============================================================================
module jcs_pilot_rotate
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter  int TAG_W  = 1,
    localparam int STAGES = ROT_ITER / 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [FFT_W-1:0] in_i,
    input  logic signed [FFT_W-1:0] in_q,
    input  logic        [  Z_W-1:0] in_angle,
    input  logic        [TAG_W-1:0] in_tag,
    output logic                    out_valid,
    output logic signed [FFT_W-1:0] out_i,
    output logic signed [FFT_W-1:0] out_q,
    output logic        [TAG_W-1:0] out_tag
);

  localparam int FRAC = 4;
  localparam int XY_W = FFT_W + 2 + FRAC;
  localparam int GAIN_SHIFT = 9;  // gain correction 311 / 512
  localparam int PROD_W = XY_W + GAIN_SHIFT;
  localparam logic signed [FFT_W-1:0] MAX_OUT = {1'b0, {(FFT_W - 1) {1'b1}}};
  localparam logic signed [FFT_W-1:0] MIN_OUT = {1'b1, {(FFT_W - 1) {1'b0}}};

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
  } rot_t;

  // One adder for both signs: the subtrahend is inverted and the carry-in
  // rides below the least significant bit
  function automatic logic signed [XY_W-1:0] add_sub(logic signed [XY_W-1:0] a,
                                                     logic signed [XY_W-1:0] b, logic subtract);
    return XY_W'(({a, 1'b1} + {b ^ {XY_W{subtract}}, subtract}) >> 1);
  endfunction

  function automatic rot_t rotate_step(rot_t v, logic negative, int iteration);
    rot_t result;
    result.x = add_sub(v.x, v.y >>> iteration, !negative);
    result.y = add_sub(v.y, v.x >>> iteration, negative);
    return result;
  endfunction

  // Width of the residual angle ahead of an iteration. The folded angle is
  // within a quarter turn, and each step leaves at most the larger of the
  // remaining bound and the step angle, so the upper bits are sign copies and
  // the later angle adders are made narrower.
  function automatic int angle_width(int iteration);
    int bound;
    bound = 1 << (Z_W - 2);
    for (int step = 0; step < iteration; step++) begin
      bound = (bound - int'(atan_step(step)) > int'(atan_step(step))) ?
          bound - int'(atan_step(step)) : int'(atan_step(step));
    end
    return $clog2(bound + 1) + 1;
  endfunction

  function automatic logic signed [FFT_W-1:0] saturate(logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] rounded;
    rounded = (value + PROD_W'(1 << (GAIN_SHIFT + FRAC - 1))) >>> (GAIN_SHIFT + FRAC);
    if (rounded > PROD_W'(MAX_OUT)) begin
      return MAX_OUT;
    end else if (rounded < PROD_W'(MIN_OUT)) begin
      return MIN_OUT;
    end
    return rounded[FFT_W-1:0];
  endfunction

  rot_t                     stage_rot   [STAGES+1];
  logic signed [   Z_W-1:0] stage_z     [STAGES+1];
  logic        [ TAG_W-1:0] stage_tag   [STAGES+3];
  logic        [STAGES+3:0] stage_valid;

  // ---------------------------------------------------------------------------
  // Fold the angle into +-pi/2
  // ---------------------------------------------------------------------------
  logic signed [  XY_W-1:0] in_x;
  logic signed [  XY_W-1:0] in_y;

  assign in_x = XY_W'(in_i) <<< FRAC;
  assign in_y = XY_W'(in_q) <<< FRAC;

  always_ff @(posedge clk) begin
    if (in_angle[Z_W-1] ^ in_angle[Z_W-2]) begin
      stage_rot[0].x <= -in_x;
      stage_rot[0].y <= -in_y;
      stage_z[0]     <= {~in_angle[Z_W-1], in_angle[Z_W-2:0]};
    end else begin
      stage_rot[0].x <= in_x;
      stage_rot[0].y <= in_y;
      stage_z[0]     <= in_angle;
    end
    stage_tag[0] <= in_tag;
  end

  // ---------------------------------------------------------------------------
  // Two iterations per stage
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int ANGLE_IN_W = angle_width(2 * s);
    localparam int ANGLE_MID_W = angle_width(2 * s + 1);
    localparam int ANGLE_OUT_W = angle_width(2 * s + 2);

    logic signed [ANGLE_IN_W-1:0] z_in;
    logic signed [ANGLE_IN_W-1:0] z_step;
    logic signed [ANGLE_MID_W-1:0] z_mid;
    logic signed [ANGLE_MID_W-1:0] z_mid_step;
    logic signed [ANGLE_OUT_W-1:0] z_out;
    rot_t first;

    assign z_in = stage_z[s][ANGLE_IN_W-1:0];
    assign z_step = ANGLE_IN_W'(atan_step(2 * s));
    assign z_mid = ANGLE_MID_W'(z_in + (z_in[ANGLE_IN_W-1] ? z_step : -z_step));
    assign z_mid_step = ANGLE_MID_W'(atan_step(2 * s + 1));
    assign z_out = ANGLE_OUT_W'(z_mid + (z_mid[ANGLE_MID_W-1] ? z_mid_step : -z_mid_step));
    assign first = rotate_step(stage_rot[s], z_in[ANGLE_IN_W-1], 2 * s);

    always_ff @(posedge clk) begin
      stage_rot[s+1] <= rotate_step(first, z_mid[ANGLE_MID_W-1], 2 * s + 1);
      stage_z[s+1]   <= Z_W'(z_out);
    end
  end

  for (genvar s = 0; s < STAGES + 2; s++) begin : g_tag
    always_ff @(posedge clk) begin
      stage_tag[s+1] <= stage_tag[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES+2:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Gain correction
  // ---------------------------------------------------------------------------
  // 311/512 leaves a total gain of 1.000278 after the 20 iterations.
  logic signed [PROD_W-1:0] part_hi_i;
  logic signed [PROD_W-1:0] part_lo_i;
  logic signed [PROD_W-1:0] part_hi_q;
  logic signed [PROD_W-1:0] part_lo_q;
  logic signed [PROD_W-1:0] scaled_i;
  logic signed [PROD_W-1:0] scaled_q;

  always_ff @(posedge clk) begin
    part_hi_i <= (PROD_W'(stage_rot[STAGES].x) <<< 8) + (PROD_W'(stage_rot[STAGES].x) <<< 6);
    part_lo_i <= (PROD_W'(stage_rot[STAGES].x) <<< 3) + PROD_W'(stage_rot[STAGES].x);
    part_hi_q <= (PROD_W'(stage_rot[STAGES].y) <<< 8) + (PROD_W'(stage_rot[STAGES].y) <<< 6);
    part_lo_q <= (PROD_W'(stage_rot[STAGES].y) <<< 3) + PROD_W'(stage_rot[STAGES].y);
    scaled_i  <= part_hi_i - part_lo_i;
    scaled_q  <= part_hi_q - part_lo_q;
    out_i     <= saturate(scaled_i);
    out_q     <= saturate(scaled_q);
    out_tag   <= stage_tag[STAGES+2];
  end

  assign out_valid = stage_valid[STAGES+3];

endmodule
