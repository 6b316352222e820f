// =============================================================================
// jcs_acq_cordic.sv : pipelined vectoring CORDIC, magnitude and angle
// =============================================================================
module jcs_acq_cordic
  import jcs_pkg::*;
#(
    parameter int IN_W  = 17,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                    in_valid,
    input logic signed [ IN_W-1:0] in_x,
    input logic signed [ IN_W-1:0] in_y,
    input logic        [TAG_W-1:0] in_tag,

    output logic                    out_valid,
    output logic        [ IN_W-1:0] out_mag,    // gain 1.6468 of the input magnitude
    output logic signed [ANG_W-1:0] out_angle,  // atan2(y, x)
    output logic        [TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int GUARD_BITS = 2;
  localparam int XY_W = IN_W + GUARD_BITS + 3;
  localparam int Z_W = ANG_W + GUARD_BITS;
  localparam int ITERATIONS = 16;
  localparam int STAGES = ITERATIONS / 2;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  // atan(2^-i) in 2^20 LSB per turn
  function automatic z_t atan_step(int i);
    case (i)
      0:       return z_t'(131072);
      1:       return z_t'(77376);
      2:       return z_t'(40884);
      3:       return z_t'(20753);
      4:       return z_t'(10417);
      5:       return z_t'(5213);
      6:       return z_t'(2607);
      7:       return z_t'(1304);
      8:       return z_t'(652);
      9:       return z_t'(326);
      10:      return z_t'(163);
      11:      return z_t'(81);
      12:      return z_t'(41);
      13:      return z_t'(20);
      14:      return z_t'(10);
      default: return z_t'(5);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Right half-plane
  // ---------------------------------------------------------------------------
  logic             valid[STAGES+1];
  xy_t              x    [STAGES+1];
  xy_t              y    [STAGES+1];
  z_t               z    [STAGES+1];
  logic [TAG_W-1:0] tag  [STAGES+1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid[0] <= 1'b0;
    end else begin
      valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    if (in_x < 0) begin
      x[0] <= -(xy_t'(in_x) <<< GUARD_BITS);
      y[0] <= -(xy_t'(in_y) <<< GUARD_BITS);
      z[0] <= z_t'(1) <<< (Z_W - 1);
    end else begin
      x[0] <= xy_t'(in_x) <<< GUARD_BITS;
      y[0] <= xy_t'(in_y) <<< GUARD_BITS;
      z[0] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Two iterations per stage
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    xy_t mid_x;
    xy_t mid_y;
    z_t  mid_z;
    xy_t end_x;
    xy_t end_y;
    z_t  end_z;

    always_comb begin
      if (y[s] >= 0) begin
        mid_x = x[s] + (y[s] >>> (2 * s));
        mid_y = y[s] - (x[s] >>> (2 * s));
        mid_z = z[s] + atan_step(2 * s);
      end else begin
        mid_x = x[s] - (y[s] >>> (2 * s));
        mid_y = y[s] + (x[s] >>> (2 * s));
        mid_z = z[s] - atan_step(2 * s);
      end
      if (mid_y >= 0) begin
        end_x = mid_x + (mid_y >>> (2 * s + 1));
        end_y = mid_y - (mid_x >>> (2 * s + 1));
        end_z = mid_z + atan_step(2 * s + 1);
      end else begin
        end_x = mid_x - (mid_y >>> (2 * s + 1));
        end_y = mid_y + (mid_x >>> (2 * s + 1));
        end_z = mid_z - atan_step(2 * s + 1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid[s+1] <= 1'b0;
      end else begin
        valid[s+1] <= valid[s];
      end
    end

    always_ff @(posedge clk) begin
      x[s+1]   <= end_x;
      y[s+1]   <= end_y;
      z[s+1]   <= end_z;
      tag[s+1] <= tag[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  assign out_valid = valid[STAGES];
  assign out_mag   = IN_W'(x[STAGES] >>> GUARD_BITS);
  assign out_angle = ANG_W'(z[STAGES] >>> GUARD_BITS);
  assign out_tag   = tag[STAGES];

endmodule
