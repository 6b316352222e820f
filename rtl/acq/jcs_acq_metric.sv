// =============================================================================
// jcs_acq_metric.sv : normalized correlation metric and angle per pair
// =============================================================================
module jcs_acq_metric
  import jcs_pkg::*;
#(
    parameter int LANES  = 1,
    parameter int TIME_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                     sum_valid,
    input logic        [       3:0] sum_pair,
    input logic                     sum_span,
    input logic        [TIME_W-1:0] sum_time,
    input logic signed [      31:0] sum_re,
    input logic signed [      31:0] sum_im,
    input logic        [      31:0] sum_energy,
    input logic signed [      31:0] sum1_re,
    input logic signed [      31:0] sum1_im,

    output logic                       met_valid,
    output logic        [         3:0] met_pair,
    output logic        [  TIME_W-1:0] met_time,
    output logic        [METRIC_W-1:0] met_rho,    // 2|gamma|/E, Q0.16
    output logic signed [   ANG_W-1:0] met_angle,
    output logic                       met_branch  // branch 1 correlates more strongly
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int NORM_W = 17;
  localparam int DEN_W = 16;
  localparam int INV_GAIN = 39797;  // 2^16 / 1.6467603, CORDIC gain removed
  localparam int INV_GAIN_W = 16;
  localparam int MIN_TERM_W = (LANES == 1) ? 6 : 2;  // energy per term below 2^MIN_TERM_W is no signal
  localparam int LZ_W = 5;
  localparam int MAX_LZ = 25 - MIN_TERM_W;
  localparam int DIV_STAGES = METRIC_W / 2;
  localparam int NUM_PAIRS = 12;

  typedef struct packed {
    logic [3:0]        pair;
    logic              live;
    logic              branch;
    logic [TIME_W-1:0] time_stamp;
    logic [DEN_W-1:0]  den;
  } tag_t;

  localparam int TAG_W = $bits(tag_t);

  // ---------------------------------------------------------------------------
  // Leading zeros of the energy
  // ---------------------------------------------------------------------------
  // An energy below the floor per term gives metric 0. Above it |gamma| stays
  // below 0.52 E (0.5 E without the term truncation of variant S) and the left
  // shift at most MAX_LZ, so the shifted sums fit 33 bits and the CORDIC
  // magnitude fits 17.
  logic                   lz_valid;
  tag_t                   lz_tag;
  logic signed [    31:0] lz_re;
  logic signed [    31:0] lz_im;
  logic        [    31:0] lz_energy;
  logic        [LZ_W-1:0] lz_count;
  logic        [LZ_W-1:0] zeros;
  logic        [    31:0] min_energy;

  assign min_energy = 32'(guard_len(mode_e'(sum_pair[3:2]), guard_e'(sum_pair[1:0]))) << MIN_TERM_W;

  always_comb begin
    zeros = LZ_W'(MAX_LZ);
    for (int b = 32 - MAX_LZ; b < 32; b++) begin
      if (sum_energy[b]) begin
        zeros = LZ_W'(31 - b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lz_valid <= 1'b0;
    end else begin
      lz_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    lz_tag.pair       <= sum_pair;
    lz_tag.live       <= sum_span && (sum_energy >= min_energy);
    lz_tag.branch     <= 1'b0;
    lz_tag.time_stamp <= sum_time;
    lz_tag.den        <= '0;
    lz_re             <= sum_re;
    lz_im             <= sum_im;
    lz_energy         <= sum_energy;
    lz_count          <= zeros;
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  logic                     nm_valid;
  tag_t                     nm_tag;
  logic signed [NORM_W-1:0] nm_x;
  logic signed [NORM_W-1:0] nm_y;
  logic signed [      32:0] shift_re;
  logic signed [      32:0] shift_im;
  logic        [      31:0] shift_energy;

  assign shift_re     = 33'(lz_re) <<< lz_count;
  assign shift_im     = 33'(lz_im) <<< lz_count;
  assign shift_energy = lz_energy << lz_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      nm_valid <= 1'b0;
    end else begin
      nm_valid <= lz_valid;
    end
  end

  always_ff @(posedge clk) begin
    nm_tag     <= lz_tag;
    nm_tag.den <= shift_energy[31:16];
    nm_x       <= shift_re[32:16];
    nm_y       <= shift_im[32:16];
  end

  // ---------------------------------------------------------------------------
  // Magnitude and angle
  // ---------------------------------------------------------------------------
  logic                     cd_valid;
  logic        [NORM_W-1:0] cd_mag;
  logic signed [ ANG_W-1:0] cd_angle;
  logic        [ TAG_W-1:0] cd_tag_bits;
  tag_t                     cd_tag;

  jcs_acq_cordic #(
      .IN_W (NORM_W),
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (nm_valid),
      .in_x     (nm_x),
      .in_y     (nm_y),
      .in_tag   (nm_tag),
      .out_valid(cd_valid),
      .out_mag  (cd_mag),
      .out_angle(cd_angle),
      .out_tag  (cd_tag_bits)
  );

  assign cd_tag = tag_t'(cd_tag_bits);

  // ---------------------------------------------------------------------------
  // Stronger branch
  // ---------------------------------------------------------------------------
  // |gamma_0|^2 and |gamma_1|^2 are compared on their top 16 bits after a
  // common normalization. The result is kept per pair and read when the same
  // sum leaves the CORDIC. Its pipeline is 6 stages against 11, and the next
  // sample's sums come at least 21 cycles later, so the entry read is always
  // the one of the same sample.
  logic [NUM_PAIRS-1:0] stronger;

  if (LANES == 1) begin : g_branch_s
    assign stronger = '0;
  end else begin : g_branch_d
    localparam int MAG_W = 31;
    localparam int SQ_IN_W = 16;

    logic                        bm_valid;
    logic        [          3:0] bm_pair;
    logic        [    MAG_W-1:0] bm_mag    [4];
    logic                        bz_valid;
    logic        [          3:0] bz_pair;
    logic        [    MAG_W-1:0] bz_mag    [4];
    logic        [          4:0] bz_count;
    logic        [          4:0] top_zeros;
    logic        [    MAG_W-1:0] top_bits;
    logic                        bn_valid;
    logic        [          3:0] bn_pair;
    logic        [  SQ_IN_W-1:0] bn_norm   [4];
    logic                        bs_valid;
    logic        [          3:0] bs_pair;
    logic        [2*SQ_IN_W-1:0] bs_square [4];
    logic                        bp_valid;
    logic        [          3:0] bp_pair;
    logic        [  2*SQ_IN_W:0] bp_power  [2];
    logic signed [         31:0] re0;
    logic signed [         31:0] im0;

    // Branch 0 part and ones' complement magnitudes
    assign re0 = sum_re - sum1_re;
    assign im0 = sum_im - sum1_im;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        bm_valid <= 1'b0;
        bz_valid <= 1'b0;
        bn_valid <= 1'b0;
        bs_valid <= 1'b0;
        bp_valid <= 1'b0;
      end else begin
        bm_valid <= sum_valid;
        bz_valid <= bm_valid;
        bn_valid <= bz_valid;
        bs_valid <= bn_valid;
        bp_valid <= bs_valid;
      end
    end

    always_ff @(posedge clk) begin
      bm_pair   <= sum_pair;
      bm_mag[0] <= MAG_W'(re0 ^ {32{re0[31]}});
      bm_mag[1] <= MAG_W'(im0 ^ {32{im0[31]}});
      bm_mag[2] <= MAG_W'(sum1_re ^ {32{sum1_re[31]}});
      bm_mag[3] <= MAG_W'(sum1_im ^ {32{sum1_im[31]}});
    end

    // Common normalization
    assign top_bits = bm_mag[0] | bm_mag[1] | bm_mag[2] | bm_mag[3];

    always_comb begin
      top_zeros = 5'(MAG_W - 1);
      for (int b = 0; b < MAG_W; b++) begin
        if (top_bits[b]) begin
          top_zeros = 5'(MAG_W - 1 - b);
        end
      end
    end

    always_ff @(posedge clk) begin
      bz_pair  <= bm_pair;
      bz_mag   <= bm_mag;
      bz_count <= top_zeros;
    end

    always_ff @(posedge clk) begin
      bn_pair <= bz_pair;
      for (int k = 0; k < 4; k++) begin
        bn_norm[k] <= SQ_IN_W'((bz_mag[k] << bz_count) >> (MAG_W - SQ_IN_W));
      end
    end

    // Powers and comparison
    always_ff @(posedge clk) begin
      bs_pair <= bn_pair;
      for (int k = 0; k < 4; k++) begin
        bs_square[k] <= bn_norm[k] * bn_norm[k];
      end
    end

    always_ff @(posedge clk) begin
      bp_pair     <= bs_pair;
      bp_power[0] <= (2 * SQ_IN_W + 1)'(bs_square[0]) + (2 * SQ_IN_W + 1)'(bs_square[1]);
      bp_power[1] <= (2 * SQ_IN_W + 1)'(bs_square[2]) + (2 * SQ_IN_W + 1)'(bs_square[3]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        stronger <= '0;
      end else if (bp_valid) begin
        stronger[bp_pair] <= bp_power[1] > bp_power[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain removal
  // ---------------------------------------------------------------------------
  logic                                gn_valid;
  tag_t                                gn_tag;
  logic signed [            ANG_W-1:0] gn_angle;
  logic        [NORM_W+INV_GAIN_W-1:0] gn_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gn_valid <= 1'b0;
    end else begin
      gn_valid <= cd_valid;
    end
  end

  always_ff @(posedge clk) begin
    gn_tag        <= cd_tag;
    gn_tag.branch <= stronger[cd_tag.pair];
    gn_angle      <= cd_angle;
    gn_product    <= cd_mag * INV_GAIN_W'(INV_GAIN);
  end

  // ---------------------------------------------------------------------------
  // Division, two quotient bits per stage
  // ---------------------------------------------------------------------------
  // The dividend 2|gamma| never exceeds the divisor E except by truncation, and
  // a quotient of one or more saturates.
  logic                       dv_valid [DIV_STAGES+1];
  tag_t                       dv_tag   [DIV_STAGES+1];
  logic signed [   ANG_W-1:0] dv_angle [DIV_STAGES+1];
  logic        [     DEN_W:0] dv_rem   [DIV_STAGES+1];
  logic        [METRIC_W-1:0] dv_quot  [DIV_STAGES+1];
  logic                       dv_sat   [DIV_STAGES+1];
  logic        [     DEN_W:0] dividend;

  assign dividend = (DEN_W + 1)'(gn_product >> (INV_GAIN_W - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dv_valid[0] <= 1'b0;
    end else begin
      dv_valid[0] <= gn_valid;
    end
  end

  always_ff @(posedge clk) begin
    dv_tag[0]   <= gn_tag;
    dv_angle[0] <= gn_angle;
    dv_rem[0]   <= dividend;
    dv_quot[0]  <= '0;
    dv_sat[0]   <= dividend >= (DEN_W + 1)'(gn_tag.den);
  end

  for (genvar s = 0; s < DIV_STAGES; s++) begin : g_div
    logic [DEN_W+1:0] trial_a;
    logic [  DEN_W:0] rem_a;
    logic             bit_a;
    logic [DEN_W+1:0] trial_b;
    logic [  DEN_W:0] rem_b;
    logic             bit_b;

    always_comb begin
      trial_a = {dv_rem[s], 1'b0};
      bit_a   = trial_a >= (DEN_W + 2)'(dv_tag[s].den);
      rem_a   = (DEN_W + 1)'(bit_a ? trial_a - (DEN_W + 2)'(dv_tag[s].den) : trial_a);
      trial_b = {rem_a, 1'b0};
      bit_b   = trial_b >= (DEN_W + 2)'(dv_tag[s].den);
      rem_b   = (DEN_W + 1)'(bit_b ? trial_b - (DEN_W + 2)'(dv_tag[s].den) : trial_b);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        dv_valid[s+1] <= 1'b0;
      end else begin
        dv_valid[s+1] <= dv_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      dv_tag[s+1]   <= dv_tag[s];
      dv_angle[s+1] <= dv_angle[s];
      dv_rem[s+1]   <= rem_b;
      dv_quot[s+1]  <= {dv_quot[s][METRIC_W-3:0], bit_a, bit_b};
      dv_sat[s+1]   <= dv_sat[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      met_valid <= 1'b0;
    end else begin
      met_valid <= dv_valid[DIV_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    met_pair   <= dv_tag[DIV_STAGES].pair;
    met_time   <= dv_tag[DIV_STAGES].time_stamp;
    met_angle  <= dv_angle[DIV_STAGES];
    met_branch <= dv_tag[DIV_STAGES].branch;
    if (!dv_tag[DIV_STAGES].live) begin
      met_rho <= '0;
    end else if (dv_sat[DIV_STAGES]) begin
      met_rho <= '1;
    end else begin
      met_rho <= dv_quot[DIV_STAGES];
    end
  end

endmodule
