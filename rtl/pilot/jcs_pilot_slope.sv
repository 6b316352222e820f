// =============================================================================
// jcs_pilot_slope.sv : least-squares phase slope and branch coherence
// =============================================================================
module jcs_pilot_slope
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_W = 50,  // sum of 2 * (i - M/2) * C_i, weighted over the branches
    localparam int SPQ_W = 38  // spacing * M (M+1) (M+2) / 6, weighted over the branches
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  sym_t                           sym,
    input  logic                           in_valid,
    input  car_rec_t                       in_rec,
    input  logic        [       ANG_W-1:0] in_angle,
    input  logic        [       MAG_W-1:0] in_mag,
    output logic                           done,
    output logic        [       NUM_W-1:0] num_mag,
    output logic                           num_neg,
    output logic        [      DIFF_W-1:0] diff_count,
    output logic        [       SPQ_W-1:0] spq,
    output logic        [MAX_BRANCHES-1:0] coherent,
    output logic        [MAX_BRANCHES-1:0] use_branch,
    output logic        [MAX_BRANCHES-1:0] deep,
    output logic        [    BRANCH_W-1:0] best_branch,
    output logic        [      WEXP_W-1:0] other_shift,
    input  logic                           cp_ok,
    input  logic        [       ORD_W+1:0] cp_count   [MAX_BRANCHES],
    input  logic signed [       COH_W-1:0] cp_cos     [MAX_BRANCHES],
    input  logic signed [       COH_W-1:0] cp_sin     [MAX_BRANCHES],
    input  logic        [       COH_W+5:0] cp_power   [MAX_BRANCHES]
);

  localparam int C_W = 30;
  localparam int G_W = 41;
  localparam int LO_W = 25;
  localparam int HI_W = NUM_W - LO_W;
  localparam int SPI_W = 17;
  localparam int SPT_W = 28;
  localparam int LEAD_SPQ_W = 37;
  localparam int DRAIN = 8;
  localparam int STEPS = 6 * BRANCHES;  // squares through the shared multiplier
  localparam int SQ_W = 2 * COH_W;
  localparam int VAR_W = SQ_W + 2;
  localparam int MSB_W = $clog2(VAR_W);
  localparam int TAIL = 11;
  localparam int PSQ_W = 14;  // |phasor|^2
  localparam int PSUM_W = PSQ_W + DIFF_W;
  localparam int PILOT_W = DIFF_W + 1;  // pilots per branch, M + 1
  localparam int SUM_W = MAG_W + PILOT_W;
  localparam int LEVEL_W = MAG_W + PILOT_W;
  localparam int ALIGN_MAX = 3;  // largest exponent step between references
  localparam int CMP_W = LEVEL_W + 3 + ALIGN_MAX;
  localparam logic signed [EXP_W:0] STEP_MAX = (EXP_W + 1)'(ALIGN_MAX);
  localparam int FINE_SHIFT = 6;
  localparam int FINE_W = MAG_W - FINE_SHIFT;
  localparam int FINE_SUM_W = FINE_W + PILOT_W;
  localparam int FINE_SQ_W = 2 * FINE_W;
  localparam int SQUARE_SUM_W = FINE_SQ_W + PILOT_W;
  localparam int INDEX_SQ_W = 2 * DIFF_W;
  localparam int A1_W = 2 * DIFF_W;
  localparam int A2_W = 3 * DIFF_W;
  localparam int WIND_W = PILOT_W + A1_W;
  localparam int POWER_W = PILOT_W + SQUARE_SUM_W + 4;  // 16 (M+1) Q
  localparam int SPREAD_W = 2 * FINE_SUM_W + 5;  // 19 P^2
  localparam int FADE_W = (POWER_W > SPREAD_W) ? POWER_W : SPREAD_W;
  localparam int TURN_BIT = ANG_W;  // a forced slot moves by 2^18
  localparam int FORCE_W = NUM_W - TURN_BIT;
  localparam logic signed [ANG_W-1:0] WIND_LIMIT = ANG_W'(87382);  // 120 degrees, ceil(2^18 / 3)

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
  logic                       s1_pilot;
  logic                       s1_lead;
  logic        [BRANCH_W-1:0] s1_branch;
  logic signed [   ANG_W-1:0] s1_diff;
  logic signed [   ANG_W-1:0] s1_bridge;
  logic        [   ANG_W-1:0] s1_angle;
  logic        [  DIFF_W-1:0] s1_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev <= '0;
      s1_valid  <= 1'b0;
      s1_pilot  <= 1'b0;
    end else begin
      if (in_valid && in_rec.sos) begin
        have_prev <= '0;
      end
      s1_valid <= 1'b0;
      s1_pilot <= in_valid && in_rec.sp;
      if (in_valid && in_rec.sp) begin
        have_prev[branch] <= 1'b1;
        s1_valid          <= have;
      end
    end
  end

  // Bridged difference from the anchor, the last pilot that was not weak
  logic [ANG_W-1:0] anchor      [BRANCHES];
  logic [ANG_W-1:0] bridge_theta[BRANCHES];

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
    s1_angle  <= unsigned_angle;
    s1_diff   <= $signed(unsigned_angle - prev_angle[branch] + sym.theta_r);
    s1_bridge <= $signed(unsigned_angle - anchor[branch] + bridge_theta[branch]);
    s1_index  <= count[branch] + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Weak pilots
  // ---------------------------------------------------------------------------
  // Pilot i >= 1 is weak when 8 n m_i 2^(e - e_prev) < S of the reference,
  // the previous symbol of the branch.
  logic        [    SUM_W-1:0] mag_sum     [BRANCHES];
  logic        [    EXP_W-1:0] exponent    [BRANCHES];
  logic        [ BRANCHES-1:0] carried;
  logic        [ BRANCHES-1:0] ref_valid;
  logic        [    SUM_W-1:0] ref_sum     [BRANCHES];
  logic        [  PILOT_W-1:0] ref_pilots  [BRANCHES];
  logic        [    EXP_W-1:0] ref_exponent[BRANCHES];
  logic signed [      EXP_W:0] exp_step;

  logic                        s1_near;
  logic        [          1:0] s1_up;
  logic        [          1:0] s1_down;
  logic        [  LEVEL_W-1:0] s1_level;
  logic        [    MAG_W-1:0] s1_mag;
  logic        [   FINE_W-1:0] s1_fine;
  logic        [FINE_SQ_W-1:0] s1_fine_sq;
  logic        [   FINE_W-1:0] fine;
  logic        [    CMP_W-1:0] level;
  logic        [    CMP_W-1:0] limit;
  logic                        weak_pilot;

  assign exp_step = $signed({1'b0, in_rec.exponent}) - $signed({1'b0, ref_exponent[branch]});
  assign fine     = FINE_W'(in_mag >> FINE_SHIFT);

  always_ff @(posedge clk) begin
    s1_near    <= ref_valid[branch] && (exp_step <= STEP_MAX) && (exp_step >= -STEP_MAX);
    s1_up      <= (exp_step > 0) ? 2'(exp_step) : '0;
    s1_down    <= (exp_step < 0) ? 2'(-exp_step) : '0;
    s1_level   <= LEVEL_W'(ref_pilots[branch]) * LEVEL_W'(in_mag);
    s1_mag     <= in_mag;
    s1_fine    <= fine;
    s1_fine_sq <= FINE_SQ_W'(fine) * FINE_SQ_W'(fine);
  end

  assign level = CMP_W'({s1_level, 3'b000}) << s1_up;
  assign limit = CMP_W'(ref_sum[s1_branch]) << s1_down;
  assign weak_pilot = s1_valid && s1_near && (level < limit);

  // Same-branch pilots are at least three cycles apart, so the anchor written
  // here is in place before the next pilot of the branch reads it.
  always_ff @(posedge clk) begin
    if (s1_pilot) begin
      if (weak_pilot) begin
        bridge_theta[s1_branch] <= bridge_theta[s1_branch] + sym.theta_r;
      end else begin
        anchor[s1_branch]       <= s1_angle;
        bridge_theta[s1_branch] <= sym.theta_r;
      end
    end
  end

  // Magnitude sums of the symbol
  logic [  FINE_SUM_W-1:0] fine_sum  [BRANCHES];
  logic [SQUARE_SUM_W-1:0] square_sum[BRANCHES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carried <= '0;
    end else begin
      if (in_valid && in_rec.sos) begin
        carried <= '0;
      end
      if (in_valid) begin
        carried[branch] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exponent[branch] <= in_rec.exponent;
    end
    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        mag_sum[b]    <= '0;
        fine_sum[b]   <= '0;
        square_sum[b] <= '0;
      end
    end
    if (s1_pilot) begin
      mag_sum[s1_branch]    <= mag_sum[s1_branch] + SUM_W'(s1_mag);
      fine_sum[s1_branch]   <= fine_sum[s1_branch] + FINE_SUM_W'(s1_fine);
      square_sum[s1_branch] <= square_sum[s1_branch] + SQUARE_SUM_W'(s1_fine_sq);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: index times difference, coherence phasor
  // ---------------------------------------------------------------------------
  logic                          s2_valid;
  logic        [   BRANCH_W-1:0] s2_branch;
  logic signed [      ANG_W-1:0] s2_diff;
  logic                          s2_weak;
  logic                          s2_high;
  logic                          s2_low;
  logic        [     DIFF_W-1:0] s2_index;
  logic        [ INDEX_SQ_W-1:0] s2_index_sq;
  logic        [ INDEX_SQ_W-1:0] index_sq      [BRANCHES];
  logic        [ INDEX_SQ_W-1:0] next_index_sq;
  logic signed [        C_W-1:0] s2_prod;
  logic        [PHASOR_BITS-1:0] s1_step;
  logic signed [            7:0] s2_cos;
  logic signed [            7:0] s2_sin;
  logic signed [            7:0] s1_cos;
  logic signed [            7:0] s1_sin;
  logic        [      PSQ_W-1:0] s2_power;

  assign s1_step = PHASOR_BITS'((s1_diff + ANG_W'(1 << (ANG_W - PHASOR_BITS - 1))) >>
                                (ANG_W - PHASOR_BITS));

  // i^2 kept as a running value, (i-1)^2 + 2i - 1
  assign next_index_sq = index_sq[s1_branch] + INDEX_SQ_W'({s1_index, 1'b0}) - 1'b1;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      index_sq[s1_branch] <= next_index_sq;
    end
    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        index_sq[b] <= '0;
      end
    end
    s2_branch   <= s1_branch;
    s2_diff     <= s1_bridge;
    s2_weak     <= weak_pilot;
    s2_high     <= (s1_bridge >= WIND_LIMIT);
    s2_low      <= (s1_bridge <= -WIND_LIMIT);
    s2_index    <= s1_index;
    s2_index_sq <= next_index_sq;
    s2_prod     <= $signed({1'b0, s1_index}) * s1_bridge;
    s2_cos      <= s1_cos;
    s2_sin      <= s1_sin;
    s2_power    <= PSQ_W'(s1_cos * s1_cos) + PSQ_W'(s1_sin * s1_sin);
  end

  assign s1_cos = phasor_cos(s1_step);
  assign s1_sin = phasor_cos(s1_step - PHASOR_BITS'(32));

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: C, G and T recursions
  // ---------------------------------------------------------------------------
  // Per difference i: C += d, G += C_old + i*d (G = i*C), N += G - T_old,
  // T += C. Same-branch pilots are at least three cycles apart.
  logic signed [     C_W-1:0] acc_c        [BRANCHES];
  logic signed [     G_W-1:0] acc_g        [BRANCHES];
  logic signed [     G_W-1:0] acc_t        [BRANCHES];
  logic signed [   COH_W-1:0] sum_cos      [BRANCHES];
  logic signed [   COH_W-1:0] sum_sin      [BRANCHES];
  logic        [  PSUM_W-1:0] sum_power    [BRANCHES];

  logic                       s3_valid;
  logic        [BRANCH_W-1:0] s3_branch;
  logic signed [       C_W:0] s3_sum;
  logic                       s4_valid;
  logic        [BRANCH_W-1:0] s4_branch;
  logic signed [     G_W-1:0] s4_g;
  logic                       s5_valid;
  logic        [BRANCH_W-1:0] s5_branch;
  logic signed [       G_W:0] s5_delta;

  // A weak slot enters the recursion with the difference 0
  logic signed [   ANG_W-1:0] s2_slot;
  logic signed [     C_W-1:0] s2_slot_prod;

  assign s2_slot      = s2_weak ? '0 : s2_diff;
  assign s2_slot_prod = s2_weak ? '0 : s2_prod;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      acc_c[s2_branch] <= acc_c[s2_branch] + C_W'(s2_slot);
      sum_cos[s2_branch] <= sum_cos[s2_branch] + COH_W'(s2_cos);
      sum_sin[s2_branch] <= sum_sin[s2_branch] + COH_W'(s2_sin);
      sum_power[s2_branch] <= sum_power[s2_branch] + PSUM_W'(s2_power);
    end
    s3_sum    <= (C_W + 1)'(acc_c[s2_branch]) + (C_W + 1)'(s2_slot_prod);
    s3_branch <= s2_branch;

    if (s3_valid) begin
      acc_g[s3_branch] <= acc_g[s3_branch] + G_W'(s3_sum);
    end
    s4_g      <= acc_g[s3_branch] + G_W'(s3_sum);
    s4_branch <= s3_branch;

    if (s4_valid) begin
      acc_t[s4_branch] <= acc_t[s4_branch] + G_W'(acc_c[s4_branch]);
    end
    s5_delta  <= (G_W + 1)'(s4_g) - (G_W + 1)'(acc_t[s4_branch]);
    s5_branch <= s4_branch;

    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        acc_c[b] <= '0;
        acc_g[b] <= '0;
        acc_t[b] <= '0;
        sum_cos[b] <= '0;
        sum_sin[b] <= '0;
        sum_power[b] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: N per branch in two halves
  // ---------------------------------------------------------------------------
  logic [    LO_W-1:0] num_lo      [BRANCHES];
  logic [    HI_W-1:0] num_hi      [BRANCHES];
  logic                s6_valid;
  logic                s6_carry;
  logic [BRANCH_W-1:0] s6_branch;
  logic [    HI_W-1:0] s6_delta_hi;
  logic [      LO_W:0] lo_sum;

  assign lo_sum = (LO_W + 1)'(num_lo[s5_branch]) + (LO_W + 1)'(s5_delta[LO_W-1:0]);

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        num_lo[b] <= '0;
        num_hi[b] <= '0;
      end
    end else begin
      if (s5_valid) begin
        num_lo[s5_branch] <= lo_sum[LO_W-1:0];
      end
      if (s6_valid) begin
        num_hi[s6_branch] <= num_hi[s6_branch] + s6_delta_hi + HI_W'(s6_carry);
      end
    end
    s6_carry    <= lo_sum[LO_W];
    s6_branch   <= s5_branch;
    s6_delta_hi <= HI_W'(s5_delta >>> LO_W);
  end

  // ---------------------------------------------------------------------------
  // Slots beyond 120 degrees
  // ---------------------------------------------------------------------------
  logic [DIFF_W-1:0] high_count[BRANCHES];
  logic [DIFF_W-1:0] low_count [BRANCHES];
  logic [  A1_W-1:0] high_a1   [BRANCHES];
  logic [  A1_W-1:0] low_a1    [BRANCHES];
  logic [  A2_W-1:0] high_a2   [BRANCHES];
  logic [  A2_W-1:0] low_a2    [BRANCHES];

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      for (int b = 0; b < BRANCHES; b++) begin
        high_count[b] <= '0;
        low_count[b]  <= '0;
        high_a1[b]    <= '0;
        low_a1[b]     <= '0;
        high_a2[b]    <= '0;
        low_a2[b]     <= '0;
      end
    end else if (s2_valid && !s2_weak) begin
      if (s2_high) begin
        high_count[s2_branch] <= high_count[s2_branch] + 1'b1;
        high_a1[s2_branch]    <= high_a1[s2_branch] + A1_W'(s2_index);
        high_a2[s2_branch]    <= high_a2[s2_branch] + A2_W'(s2_index_sq);
      end
      if (s2_low) begin
        low_count[s2_branch] <= low_count[s2_branch] + 1'b1;
        low_a1[s2_branch]    <= low_a1[s2_branch] + A1_W'(s2_index);
        low_a2[s2_branch]    <= low_a2[s2_branch] + A2_W'(s2_index_sq);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization sums of the lead branch
  // ---------------------------------------------------------------------------
  logic [     SPI_W-1:0] sp_i;
  logic [     SPT_W-1:0] sp_t;
  logic [LEAD_SPQ_W-1:0] sp_q;
  logic                  lead2;
  logic                  lead3;
  logic [  BRANCH_W-1:0] lead_branch;

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      lead_branch <= branch;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      sp_i <= '0;
      sp_t <= '0;
      sp_q <= '0;
    end else begin
      if (s1_valid && s1_lead) begin
        sp_i <= sp_i + SPI_W'(sym.spacing);
      end
      if (lead2) begin
        sp_t <= sp_t + SPT_W'(sp_i);
      end
      if (lead3) begin
        sp_q <= sp_q + LEAD_SPQ_W'(sp_t);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline and end of symbol
  // ---------------------------------------------------------------------------
  logic [DRAIN-1:0] eos_pipe;
  logic [  STEPS:0] square_pipe;
  logic [ TAIL-1:0] tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid    <= 1'b0;
      s3_valid    <= 1'b0;
      s4_valid    <= 1'b0;
      s5_valid    <= 1'b0;
      s6_valid    <= 1'b0;
      lead2       <= 1'b0;
      lead3       <= 1'b0;
      eos_pipe    <= '0;
      square_pipe <= '0;
      tail        <= '0;
      done        <= 1'b0;
    end else begin
      s2_valid    <= s1_valid;
      s3_valid    <= s2_valid;
      s4_valid    <= s3_valid;
      s5_valid    <= s4_valid;
      s6_valid    <= s5_valid;
      lead2       <= s1_valid && s1_lead;
      lead3       <= lead2;
      eos_pipe    <= {eos_pipe[DRAIN-2:0], in_valid && in_rec.eos};
      square_pipe <= {square_pipe[STEPS-1:0], eos_pipe[DRAIN-1]};
      tail        <= {tail[TAIL-2:0], square_pipe[STEPS]};
      done        <= tail[TAIL-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Winding sign, deep fade and forced slots, one branch per cycle
  // ---------------------------------------------------------------------------
  // Runs after the numerators are captured. A forced slot counts as
  // d_i + s 2^18, so a deep branch adds s 2^18 sum i (M + 1 - i) over its
  // forced slots, (M + 1) A1 - A2, to its numerator.
  logic                    fold_busy;
  logic [    BRANCH_W-1:0] fold_branch;
  logic [    BRANCHES-1:0] sign_valid;
  logic [    BRANCHES-1:0] sign_negative;
  logic                    fold_negative;
  logic [MAX_BRANCHES-1:0] deep_now;

  logic                    f1_valid;
  logic [    BRANCH_W-1:0] f1_branch;
  logic                    f1_negative;
  logic                    f1_present;
  logic [     PILOT_W-1:0] f1_pilots;
  logic [  FINE_SUM_W-1:0] f1_fine_sum;
  logic [SQUARE_SUM_W-1:0] f1_square_sum;
  logic [        A1_W-1:0] f1_a1;
  logic [        A2_W-1:0] f1_a2;

  logic                    f2_valid;
  logic [    BRANCH_W-1:0] f2_branch;
  logic                    f2_negative;
  logic                    f2_present;
  logic [     POWER_W-1:0] f2_power;
  logic [2*FINE_SUM_W-1:0] f2_spread;
  logic [      WIND_W-1:0] f2_weight;
  logic [        A2_W-1:0] f2_a2;

  logic                    f3_valid;
  logic [    BRANCH_W-1:0] f3_branch;
  logic                    f3_negative;
  logic                    f3_present;
  logic [      FADE_W-1:0] f3_power;
  logic [      FADE_W-1:0] f3_spread;
  logic [     FORCE_W-1:0] f3_wind;

  logic                    f4_valid;
  logic [    BRANCH_W-1:0] f4_branch;
  logic                    f4_deep;
  logic [     FORCE_W-1:0] f4_wind;

  // Reference of the next symbol, for every branch this symbol carried
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= '0;
    end else if (eos_pipe[DRAIN-1]) begin
      ref_valid <= ref_valid | carried;
    end
  end

  always_ff @(posedge clk) begin
    if (eos_pipe[DRAIN-1]) begin
      for (int b = 0; b < BRANCHES; b++) begin
        if (carried[b]) begin
          ref_sum[b]      <= mag_sum[b];
          ref_pilots[b]   <= have_prev[b] ? PILOT_W'(count[b]) + 1'b1 : '0;
          ref_exponent[b] <= exponent[b];
        end
      end
    end
  end

  // Winding sign
  always_comb begin
    if ((DIFF_W + 1)'(high_count[fold_branch]) > (DIFF_W + 1)'(low_count[fold_branch]) + 1'b1) begin
      fold_negative = 1'b0;
    end else if ((DIFF_W + 1)'(low_count[fold_branch]) >
                 (DIFF_W + 1)'(high_count[fold_branch]) + 1'b1) begin
      fold_negative = 1'b1;
    end else if (sign_valid[fold_branch]) begin
      fold_negative = sign_negative[fold_branch];
    end else begin
      fold_negative = (high_count[fold_branch] < low_count[fold_branch]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_busy     <= 1'b0;
      fold_branch   <= '0;
      sign_valid    <= '0;
      sign_negative <= '0;
      f1_valid      <= 1'b0;
      f2_valid      <= 1'b0;
      f3_valid      <= 1'b0;
      f4_valid      <= 1'b0;
    end else begin
      f1_valid <= fold_busy;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      f4_valid <= f3_valid;
      if (eos_pipe[DRAIN-1]) begin
        fold_busy   <= 1'b1;
        fold_branch <= '0;
      end else if (fold_busy) begin
        if (fold_branch == BRANCH_W'(BRANCHES - 1)) begin
          fold_busy   <= 1'b0;
          fold_branch <= '0;
        end else begin
          fold_branch <= fold_branch + 1'b1;
        end
      end
      if (fold_busy && (count[fold_branch] != '0)) begin
        sign_valid[fold_branch]    <= 1'b1;
        sign_negative[fold_branch] <= fold_negative;
      end
    end
  end

  always_ff @(posedge clk) begin
    // fold
    f1_branch     <= fold_branch;
    f1_negative   <= fold_negative;
    f1_present    <= (count[fold_branch] != '0);
    f1_pilots     <= PILOT_W'(count[fold_branch]) + 1'b1;
    f1_fine_sum   <= fine_sum[fold_branch];
    f1_square_sum <= square_sum[fold_branch];
    f1_a1         <= fold_negative ? high_a1[fold_branch] : low_a1[fold_branch];
    f1_a2         <= fold_negative ? high_a2[fold_branch] : low_a2[fold_branch];
    // f1
    f2_branch     <= f1_branch;
    f2_negative   <= f1_negative;
    f2_present    <= f1_present;
    f2_power      <= (POWER_W'(f1_pilots) * POWER_W'(f1_square_sum)) << 4;
    f2_spread     <= (2 * FINE_SUM_W)'(f1_fine_sum) * (2 * FINE_SUM_W)'(f1_fine_sum);
    f2_weight     <= WIND_W'(f1_pilots) * WIND_W'(f1_a1);
    f2_a2         <= f1_a2;
    // f2
    f3_branch     <= f2_branch;
    f3_negative   <= f2_negative;
    f3_present    <= f2_present;
    f3_power      <= FADE_W'(f2_power);
    f3_spread     <= (FADE_W'(f2_spread) << 4) + (FADE_W'(f2_spread) << 1) + FADE_W'(f2_spread);
    f3_wind       <= FORCE_W'(f2_weight - WIND_W'(f2_a2));
    // f3
    f4_branch     <= f3_branch;
    f4_deep       <= f3_present && (f3_power >= f3_spread);
    f4_wind       <= f3_negative ? -f3_wind : f3_wind;
  end

  // ---------------------------------------------------------------------------
  // Branch coherence
  // ---------------------------------------------------------------------------
  // Coherence is |sum of unit phasors of the wrapped differences| / M. A branch
  // is coherent when it reaches coh_threshold / 256. The phase variance of a
  // branch is measured as n sum|p|^2 - |sum p|^2 over n phasors, which never
  // goes negative although the table amplitudes ripple by 1%, plus a floor of
  // (64 n)^2 / 4096 for the 7-bit phasor angle.
  logic signed [       COH_W-1:0] end_cos    [MAX_BRANCHES];
  logic signed [       COH_W-1:0] end_sin    [MAX_BRANCHES];
  logic        [      DIFF_W-1:0] end_count  [MAX_BRANCHES];
  logic signed [       NUM_W-1:0] end_num    [MAX_BRANCHES];
  logic        [        SQ_W-1:0] cos_sq     [MAX_BRANCHES];
  logic        [        SQ_W-1:0] sin_sq     [MAX_BRANCHES];
  logic        [    DIFF_W+8-1:0] thr_count  [MAX_BRANCHES];
  logic        [      PSUM_W-1:0] end_power  [MAX_BRANCHES];
  logic signed [       COH_W-1:0] var_cos    [MAX_BRANCHES];
  logic signed [       COH_W-1:0] var_sin    [MAX_BRANCHES];
  logic        [      DIFF_W-1:0] var_count  [MAX_BRANCHES];
  logic        [        SQ_W-1:0] var_cos_sq [MAX_BRANCHES];
  logic        [        SQ_W-1:0] var_sin_sq [MAX_BRANCHES];
  logic        [          SQ_W:0] var_mag_sq [MAX_BRANCHES];
  logic                           from_cp;
  logic        [       VAR_W-1:0] spread     [MAX_BRANCHES];
  logic        [          SQ_W:0] mag_sq     [MAX_BRANCHES];
  logic        [          SQ_W:0] limit_sq   [MAX_BRANCHES];
  logic        [       VAR_W-1:0] full_sq    [MAX_BRANCHES];
  logic        [       VAR_W-1:0] variance   [MAX_BRANCHES];
  logic        [       VAR_W-1:0] spread_left[MAX_BRANCHES];
  logic        [         MSB_W:0] var_log    [MAX_BRANCHES];
  logic        [MAX_BRANCHES-1:0] present;
  logic        [MAX_BRANCHES-1:0] above;

  // ---------------------------------------------------------------------------
  // Squares, one per cycle
  // ---------------------------------------------------------------------------
  // The six squares of each branch share one multiplier and are done before
  // the tail starts. The floor term (64 n)^2 / 4096 is taken as n^2.
  typedef enum logic [2:0] {
    SQUARE_COS,
    SQUARE_SIN,
    SQUARE_VAR_COS,
    SQUARE_VAR_SIN,
    SQUARE_COUNT,
    SQUARE_LIMIT
  } square_e;

  logic                       square_busy;
  square_e                    square_kind;
  logic        [BRANCH_W-1:0] square_branch;
  logic signed [   COH_W-1:0] square_next;
  logic                       operand_valid;
  square_e                    operand_kind;
  logic        [BRANCH_W-1:0] operand_branch;
  logic signed [   COH_W-1:0] operand;
  logic                       product_valid;
  square_e                    product_kind;
  logic        [BRANCH_W-1:0] product_branch;
  logic        [    SQ_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_busy   <= 1'b0;
      square_kind   <= SQUARE_COS;
      square_branch <= '0;
      operand_valid <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      operand_valid <= square_busy;
      product_valid <= operand_valid;
      if (eos_pipe[DRAIN-1]) begin
        square_busy   <= 1'b1;
        square_kind   <= SQUARE_COS;
        square_branch <= '0;
      end else if (square_busy) begin
        if (square_kind != SQUARE_LIMIT) begin
          square_kind <= square_e'(square_kind + 1'b1);
        end else begin
          square_kind <= SQUARE_COS;
          if (square_branch == BRANCH_W'(BRANCHES - 1)) begin
            square_busy   <= 1'b0;
            square_branch <= '0;
          end else begin
            square_branch <= square_branch + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    case (square_kind)
      SQUARE_COS:     square_next = end_cos[square_branch];
      SQUARE_SIN:     square_next = end_sin[square_branch];
      SQUARE_VAR_COS: square_next = var_cos[square_branch];
      SQUARE_VAR_SIN: square_next = var_sin[square_branch];
      SQUARE_COUNT:   square_next = COH_W'(var_count[square_branch]);
      default:        square_next = COH_W'(thr_count[square_branch][DIFF_W+7:2]);
    endcase
  end

  always_ff @(posedge clk) begin
    operand        <= square_next;
    operand_kind   <= square_kind;
    operand_branch <= square_branch;
    product        <= SQ_W'(operand * operand);
    product_kind   <= operand_kind;
    product_branch <= operand_branch;
    for (int b = BRANCHES; b < MAX_BRANCHES; b++) begin
      cos_sq[b]     <= '0;
      sin_sq[b]     <= '0;
      var_cos_sq[b] <= '0;
      var_sin_sq[b] <= '0;
      full_sq[b]    <= '0;
      limit_sq[b]   <= '0;
    end
    if (product_valid) begin
      case (product_kind)
        SQUARE_COS:     cos_sq[product_branch] <= product;
        SQUARE_SIN:     sin_sq[product_branch] <= product;
        SQUARE_VAR_COS: var_cos_sq[product_branch] <= product;
        SQUARE_VAR_SIN: var_sin_sq[product_branch] <= product;
        SQUARE_COUNT:   full_sq[product_branch] <= VAR_W'(product);
        default:        limit_sq[product_branch] <= (SQ_W + 1)'(product);
      endcase
    end
  end

  // Base-2 logarithm in half steps: twice the leading-one position plus the
  // bit below it
  function automatic logic [MSB_W:0] half_log(logic [VAR_W-1:0] value);
    logic [MSB_W:0] result;
    result = '0;
    for (int bit_index = 1; bit_index < VAR_W; bit_index++) begin
      if (value[bit_index]) begin
        result = {MSB_W'(bit_index), value[bit_index-1]};
      end
    end
    return result;
  endfunction

  // The variance comes from the continual-pilot changes since the previous
  // symbol when every branch has them, because the scattered-pilot differences
  // also spread with the frequency selectivity of the channel
  always_comb begin
    from_cp = cp_ok;
    for (int b = 0; b < BRANCHES; b++) begin
      if ((count[b] != '0) && (cp_count[b] == '0)) begin
        from_cp = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eos_pipe[DRAIN-1]) begin
      for (int b = 0; b < MAX_BRANCHES; b++) begin
        end_cos[b]   <= '0;
        end_sin[b]   <= '0;
        end_count[b] <= '0;
        end_num[b]   <= '0;
        end_power[b] <= '0;
      end
      for (int b = 0; b < BRANCHES; b++) begin
        end_power[b] <= from_cp ? PSUM_W'(cp_power[b]) : sum_power[b];
        end_cos[b]   <= sum_cos[b];
        end_sin[b]   <= sum_sin[b];
        end_count[b] <= count[b];
        end_num[b]   <= {num_hi[b], num_lo[b]};
        var_cos[b]   <= from_cp ? cp_cos[b] : sum_cos[b];
        var_sin[b]   <= from_cp ? cp_sin[b] : sum_sin[b];
        var_count[b] <= from_cp ? DIFF_W'(cp_count[b]) : count[b];
      end
      diff_count <= count[lead_branch];
    end else if (f4_valid && f4_deep) begin
      end_num[f4_branch][NUM_W-1:TURN_BIT] <= end_num[f4_branch][NUM_W-1:TURN_BIT] + f4_wind;
    end
    if (eos_pipe[DRAIN-1]) begin
      deep_now <= '0;
    end else if (f4_valid) begin
      deep_now[f4_branch] <= f4_deep;
    end
    for (int b = 0; b < MAX_BRANCHES; b++) begin
      // tail[0]
      thr_count[b] <= (DIFF_W + 8)'(end_count[b]) * (DIFF_W + 8)'(sym.coh_threshold);
      present[b] <= (end_count[b] != '0);
      // tail[1]
      mag_sq[b] <= (SQ_W + 1)'(cos_sq[b]) + (SQ_W + 1)'(sin_sq[b]);
      spread[b] <= VAR_W'(var_count[b]) * VAR_W'(end_power[b]);
      var_mag_sq[b] <= (SQ_W + 1)'(var_cos_sq[b]) + (SQ_W + 1)'(var_sin_sq[b]);
      // tail[2]
      above[b] <= (mag_sq[b] >= limit_sq[b]);
      spread_left[b] <= spread[b] - VAR_W'(var_mag_sq[b]);
      // tail[3]
      variance[b] <= spread_left[b] + full_sq[b];
      // tail[4]
      var_log[b] <= half_log(variance[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Branch weights
  // ---------------------------------------------------------------------------
  // The branch with the smaller phase variance gets weight 1 and the other
  // 2^-other_shift, the square of the variance ratio, taken from the gap of
  // the half-step logarithms. The square is used because the wrapped slope of
  // a weak branch fails faster than its phase variance grows. A gap of one
  // half step counts as equal.
  // Branches below the threshold get no weight, unless no branch reaches it.
  logic [MAX_BRANCHES-1:0] coherent_now;
  logic [MAX_BRANCHES-1:0] selected;
  logic [    BRANCH_W-1:0] other_branch;
  logic                    use_other;
  logic [         MSB_W:0] log_gap;

  assign coherent_now = above & present;
  assign selected = (coherent_now != '0) ? coherent_now : present;
  assign other_branch = BRANCH_W'(!best_branch);
  assign use_other = (BRANCHES > 1) && (use_branch == '1);
  assign log_gap = (var_log[1] < var_log[0]) ? (var_log[0] - var_log[1]) :
                                                (var_log[1] - var_log[0]);

  always_ff @(posedge clk) begin
    if (tail[5]) begin
      coherent    <= coherent_now;
      use_branch  <= selected;
      deep        <= deep_now;
      other_shift <= '0;
      best_branch <= '0;
      if (BRANCHES > 1) begin
        if (selected == 2'b10) begin
          best_branch <= 1'b1;
        end else if (selected == 2'b11) begin
          best_branch <= BRANCH_W'(var_log[1] < var_log[0]);
          other_shift <= (log_gap <= (MSB_W + 1)'(1)) ? '0 :
                         (log_gap > (MSB_W + 1)'((1 << WEXP_W) - 1)) ? '1 : WEXP_W'(log_gap);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted numerator and denominator
  // ---------------------------------------------------------------------------
  logic signed [NUM_W-1:0] base;
  logic signed [NUM_W-1:0] shifted;
  logic signed [NUM_W-1:0] other_scaled;
  logic        [ LO_W-1:0] comb_lo;
  logic        [ HI_W-1:0] comb_hi;
  logic                    comb_carry;
  logic        [   LO_W:0] comb_lo_sum;

  // Kept apart from the select below, where an unsigned zero would turn the
  // arithmetic shift into a logical one
  assign other_scaled = end_num[other_branch] >>> other_shift;
  assign comb_lo_sum  = (LO_W + 1)'(base[LO_W-1:0]) + (LO_W + 1)'(shifted[LO_W-1:0]);

  always_ff @(posedge clk) begin
    // tail[6]
    if (tail[6]) begin
      base    <= (use_branch[best_branch]) ? end_num[best_branch] : '0;
      shifted <= use_other ? other_scaled : '0;
      spq     <= SPQ_W'(sp_q) + (use_other ? SPQ_W'(sp_q >> other_shift) : '0);
    end
    // tail[7]
    comb_lo    <= comb_lo_sum[LO_W-1:0];
    comb_carry <= comb_lo_sum[LO_W];
    // tail[8]
    comb_hi    <= base[NUM_W-1:LO_W] + shifted[NUM_W-1:LO_W] + HI_W'(comb_carry);
  end

  // ---------------------------------------------------------------------------
  // Magnitude of N in two halves
  // ---------------------------------------------------------------------------
  logic [LO_W:0] neg_lo;
  logic          neg_carry;

  assign neg_lo = {1'b0, ~comb_lo} + 1'b1;

  always_ff @(posedge clk) begin
    if (tail[9]) begin
      num_neg           <= comb_hi[HI_W-1];
      num_mag[LO_W-1:0] <= comb_hi[HI_W-1] ? neg_lo[LO_W-1:0] : comb_lo;
      neg_carry         <= neg_lo[LO_W];
    end
    if (tail[10]) begin
      num_mag[NUM_W-1:LO_W] <= num_neg ? (~comb_hi + HI_W'(neg_carry)) : comb_hi;
    end
  end

endmodule
