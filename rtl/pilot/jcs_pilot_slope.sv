// =============================================================================
// jcs_pilot_slope.sv : least-squares phase slope of the scattered pilots
// =============================================================================
module jcs_pilot_slope
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_W = 50,  // sum of 2 * (i - M/2) * C_i over the branches
    localparam int SPQ_W = 37  // spacing * M (M+1) (M+2) / 6
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  sym_t                  sym,
    input  logic                  in_valid,
    input  car_rec_t              in_rec,
    input  logic     [ ANG_W-1:0] in_angle,
    output logic                  done,
    output logic     [ NUM_W-1:0] num_mag,
    output logic                  num_neg,
    output logic     [       1:0] branch_count,
    output logic     [DIFF_W-1:0] diff_count,
    output logic     [ SPQ_W-1:0] spq
);

  localparam int C_W = 30;
  localparam int G_W = 41;
  localparam int LO_W = 25;
  localparam int HI_W = NUM_W - LO_W;
  localparam int SPI_W = 17;
  localparam int SPT_W = 28;
  localparam int DRAIN = 8;

  // ---------------------------------------------------------------------------
  // Stage 1: wrapped differences
  // ---------------------------------------------------------------------------
  logic [   ANG_W-1:0] prev_angle     [BRANCHES];
  logic [BRANCHES-1:0] have_prev;
  logic [  DIFF_W-1:0] count          [BRANCHES];
  logic [   ANG_W-1:0] unsigned_angle;
  logic [BRANCH_W-1:0] branch;
  logic                have;

  assign branch         = (BRANCHES > 1) ? in_rec.branch : '0;
  assign unsigned_angle = in_angle + (in_rec.sp_sign ? ANG_W'(1 << (ANG_W - 1)) : '0);
  assign have           = !in_rec.sos && have_prev[branch];

  logic                       s1_valid;
  logic                       s1_lead;
  logic        [BRANCH_W-1:0] s1_branch;
  logic signed [   ANG_W-1:0] s1_diff;
  logic        [  DIFF_W-1:0] s1_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev <= '0;
      s1_valid  <= 1'b0;
    end else begin
      if (in_valid && in_rec.sos) begin
        have_prev <= '0;
      end
      s1_valid <= 1'b0;
      if (in_valid && in_rec.sp) begin
        have_prev[branch] <= 1'b1;
        s1_valid          <= have;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        count[b] <= '0;
      end
    end
    if (in_valid && in_rec.sp) begin
      prev_angle[branch] <= unsigned_angle;
      if (have) begin
        count[branch] <= count[branch] + 1'b1;
      end
    end
    s1_branch <= branch;
    s1_lead   <= in_rec.lead;
    s1_diff   <= $signed(unsigned_angle - prev_angle[branch] + sym.theta_r);
    s1_index  <= count[branch] + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: index times difference
  // ---------------------------------------------------------------------------
  logic                       s2_valid;
  logic        [BRANCH_W-1:0] s2_branch;
  logic signed [   ANG_W-1:0] s2_diff;
  logic signed [     C_W-1:0] s2_prod;

  always_ff @(posedge clk) begin
    s2_branch <= s1_branch;
    s2_diff   <= s1_diff;
    s2_prod   <= $signed({1'b0, s1_index}) * s1_diff;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: C, G and T recursions
  // ---------------------------------------------------------------------------
  // Per difference i: C += d, G += C_old + i*d (G = i*C), N += G - T_old,
  // T += C. Same-branch pilots are at least three cycles apart.
  logic signed [     C_W-1:0] acc_c     [BRANCHES];
  logic signed [     G_W-1:0] acc_g     [BRANCHES];
  logic signed [     G_W-1:0] acc_t     [BRANCHES];

  logic                       s3_valid;
  logic        [BRANCH_W-1:0] s3_branch;
  logic signed [       C_W:0] s3_sum;
  logic                       s4_valid;
  logic        [BRANCH_W-1:0] s4_branch;
  logic signed [     G_W-1:0] s4_g;
  logic                       s5_valid;
  logic signed [       G_W:0] s5_delta;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      acc_c[s2_branch] <= acc_c[s2_branch] + C_W'(s2_diff);
    end
    s3_sum    <= (C_W + 1)'(acc_c[s2_branch]) + (C_W + 1)'(s2_prod);
    s3_branch <= s2_branch;

    if (s3_valid) begin
      acc_g[s3_branch] <= acc_g[s3_branch] + G_W'(s3_sum);
    end
    s4_g      <= acc_g[s3_branch] + G_W'(s3_sum);
    s4_branch <= s3_branch;

    if (s4_valid) begin
      acc_t[s4_branch] <= acc_t[s4_branch] + G_W'(acc_c[s4_branch]);
    end
    s5_delta <= (G_W + 1)'(s4_g) - (G_W + 1)'(acc_t[s4_branch]);

    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        acc_c[b] <= '0;
        acc_g[b] <= '0;
        acc_t[b] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: N in two halves
  // ---------------------------------------------------------------------------
  logic [LO_W-1:0] num_lo;
  logic [HI_W-1:0] num_hi;
  logic            s6_valid;
  logic            s6_carry;
  logic [HI_W-1:0] s6_delta_hi;
  logic [  LO_W:0] lo_sum;

  assign lo_sum = (LO_W + 1)'(num_lo) + (LO_W + 1)'(s5_delta[LO_W-1:0]);

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      num_lo <= '0;
      num_hi <= '0;
    end else begin
      if (s5_valid) begin
        num_lo <= lo_sum[LO_W-1:0];
      end
      if (s6_valid) begin
        num_hi <= num_hi + s6_delta_hi + HI_W'(s6_carry);
      end
    end
    s6_carry    <= lo_sum[LO_W];
    s6_delta_hi <= HI_W'(s5_delta >>> LO_W);
  end

  // ---------------------------------------------------------------------------
  // Normalization sums of the lead branch
  // ---------------------------------------------------------------------------
  logic [   SPI_W-1:0] sp_i;
  logic [   SPT_W-1:0] sp_t;
  logic                lead2;
  logic                lead3;
  logic [BRANCH_W-1:0] lead_branch;
  logic [         1:0] active_branches;

  always_comb begin
    active_branches = '0;
    for (int b = 0; b < BRANCHES; b++) begin
      active_branches = active_branches + 2'(count[b] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      lead_branch <= branch;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      sp_i <= '0;
      sp_t <= '0;
      spq  <= '0;
    end else begin
      if (s1_valid && s1_lead) begin
        sp_i <= sp_i + SPI_W'(sym.spacing);
      end
      if (lead2) begin
        sp_t <= sp_t + SPT_W'(sp_i);
      end
      if (lead3) begin
        spq <= spq + SPQ_W'(sp_t);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline and end of symbol
  // ---------------------------------------------------------------------------
  logic [DRAIN-1:0] eos_pipe;
  logic [      1:0] sign_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      s6_valid  <= 1'b0;
      lead2     <= 1'b0;
      lead3     <= 1'b0;
      eos_pipe  <= '0;
      sign_step <= '0;
      done      <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      s4_valid  <= s3_valid;
      s5_valid  <= s4_valid;
      s6_valid  <= s5_valid;
      lead2     <= s1_valid && s1_lead;
      lead3     <= lead2;
      eos_pipe  <= {eos_pipe[DRAIN-2:0], in_valid && in_rec.eos};
      sign_step <= {sign_step[0], eos_pipe[DRAIN-1]};
      done      <= sign_step[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude of N in two halves
  // ---------------------------------------------------------------------------
  logic [LO_W:0] neg_lo;
  logic          neg_carry;

  assign neg_lo = {1'b0, ~num_lo} + 1'b1;

  always_ff @(posedge clk) begin
    if (eos_pipe[DRAIN-1]) begin
      num_neg           <= num_hi[HI_W-1];
      diff_count        <= count[lead_branch];
      branch_count      <= active_branches;
      num_mag[LO_W-1:0] <= num_hi[HI_W-1] ? neg_lo[LO_W-1:0] : num_lo;
      neg_carry         <= neg_lo[LO_W];
    end
    if (sign_step[0]) begin
      num_mag[NUM_W-1:LO_W] <= num_neg ? (~num_hi + HI_W'(neg_carry)) : num_hi;
    end
  end

endmodule
