// =============================================================================
// jcs_eq_noise.sv : per-branch pilot noise power and combining weight
// =============================================================================
module jcs_eq_noise
  import jcs_pkg::*;
#(
    parameter  int BRANCHES = 1,
    localparam int HEXP_W   = 6,
    localparam int HM_W     = 16,
    localparam int WM_W     = 16,
    localparam int WX_W     = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Pass control
    input logic                pass_start,
    input logic [         2:0] period,
    input logic [BRANCHES-1:0] clear,
    input logic                update,
    input logic [BRANCHES-1:0] update_branches,

    // New pilot beside the turned entry it replaces
    input logic                       pair_valid,
    input logic        [BRANCH_W-1:0] pair_branch,
    input logic signed [    HM_W-1:0] pair_new_i,
    input logic signed [    HM_W-1:0] pair_new_q,
    input logic        [  HEXP_W-1:0] pair_new_exponent,
    input logic signed [    HM_W-1:0] pair_old_i,
    input logic signed [    HM_W-1:0] pair_old_q,
    input logic        [  HEXP_W-1:0] pair_old_exponent,

    // Weight 1 / sigma^2 = (mantissa / 2^15) * 2^exponent
    output logic        [BRANCHES-1:0][WM_W-1:0] weight_mantissa,
    output logic signed [BRANCHES-1:0][WX_W-1:0] weight_exponent,
    output logic        [BRANCHES-1:0]           measured,
    output logic                                 busy
);

  // verilog_format: off
  localparam int OLD_W    = 18;              // old entry at the new exponent
  localparam int WIDE_W    = 48;
  localparam int HALF_W   = WIDE_W / 2;
  localparam int COUNT_W  = GRID_W + 1;      // pilots of one pass
  localparam int TN_W     = 29;              // T after normalization
  localparam int GUARD    = 2;
  localparam int V_W      = 32;              // CORDIC vector
  localparam int ITER     = 26;
  localparam int ITER_W   = 5;
  localparam int GAIN_N   = 12;
  localparam int RM_W     = 24;              // smoothed residual mantissa
  localparam int NS_W     = COUNT_W + 8;     // smoothed count, 8 fractional bits
  localparam int RX_W     = 10;
  localparam int R_W      = 17;
  localparam int M_W      = 16;
  localparam int TAKEN_W  = 4;               // measurements since the last drop
  localparam int LIMIT_W  = 2 * M_W + 1;     // outlier limit, top bit saturates
  // verilog_format: on

  typedef logic signed [V_W-1:0] vec_t;
  typedef logic signed [RX_W-1:0] rexp_t;

  // 2 / K as a sum of signed powers of two, K the gain of 26 iterations
  localparam logic [4:0] GAIN_SHIFT[GAIN_N] = '{
      5'd0,
      5'd2,
      5'd5,
      5'd8,
      5'd11,
      5'd13,
      5'd15,
      5'd19,
      5'd22,
      5'd24,
      5'd26,
      5'd28
  };
  localparam logic [GAIN_N-1:0] GAIN_MINUS = 12'b0011_1001_1100;

  // Position of the highest set bit plus one
  function automatic logic [5:0] bit_length(logic [WIDE_W-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < WIDE_W; bit_index++) begin
      if (value[bit_index]) begin
        length = 6'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Limit L such that product * 2^exponent > limit exactly when product > L,
  // the top bit set when no 32-bit product exceeds it
  function automatic logic [LIMIT_W-1:0] outlier_bound(logic [NS_W-1:0] limit,
                                                       logic signed [RX_W-1:0] exponent);
    logic [2*LIMIT_W-1:0] wide;
    if (exponent >= 0) begin
      return (exponent >= RX_W'(NS_W)) ? '0 : LIMIT_W'(limit >> exponent);
    end
    if (-exponent >= RX_W'(LIMIT_W)) begin
      return {1'b1, {(LIMIT_W - 1) {1'b0}}};
    end
    wide = (2 * LIMIT_W)'(limit) << (-exponent);
    if (wide >= (2 * LIMIT_W)'(1) << (LIMIT_W - 1)) begin
      return {1'b1, {(LIMIT_W - 1) {1'b0}}};
    end
    return LIMIT_W'(wide);
  endfunction

  // ---------------------------------------------------------------------------
  // Pair alignment to the new pilot's exponent
  // ---------------------------------------------------------------------------
  function automatic logic signed [OLD_W-1:0] align_old(logic signed [HM_W-1:0] mantissa,
                                                        logic signed [HEXP_W:0] distance);
    logic signed [OLD_W+HM_W-1:0] wide;
    if (distance <= -(HEXP_W + 1)'(HM_W)) begin
      return OLD_W'(mantissa >>> (HM_W - 1));
    end
    if (distance < 0) begin
      return OLD_W'(mantissa >>> (-distance));
    end
    if (mantissa == '0) begin
      return '0;
    end
    if (distance >= (HEXP_W + 1)'(OLD_W)) begin
      return mantissa[HM_W-1] ? OLD_W'(-(2 ** (OLD_W - 1))) : OLD_W'(2 ** (OLD_W - 1) - 1);
    end
    wide = (OLD_W + HM_W)'(mantissa) <<< distance;
    if (wide > (OLD_W + HM_W)'(2 ** (OLD_W - 1) - 1)) begin
      return OLD_W'(2 ** (OLD_W - 1) - 1);
    end
    if (wide < -(OLD_W + HM_W)'(2 ** (OLD_W - 1))) begin
      return OLD_W'(-(2 ** (OLD_W - 1)));
    end
    return OLD_W'(wide);
  endfunction

  logic signed [HEXP_W:0] old_distance;

  assign old_distance = (HEXP_W + 1)'(pair_old_exponent) - (HEXP_W + 1)'(pair_new_exponent);

  logic [6:1] acc_valid;
  logic [BRANCH_W-1:0] acc_branch[6:1];
  logic [HEXP_W-1:0] acc_exponent[6:1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_valid <= '0;
    end else begin
      acc_valid <= {acc_valid[5:1], pair_valid};
    end
  end

  always_ff @(posedge clk) begin
    acc_branch[1]   <= pair_branch;
    acc_exponent[1] <= pair_new_exponent;
    for (int s = 2; s <= 6; s++) begin
      acc_branch[s]   <= acc_branch[s-1];
      acc_exponent[s] <= acc_exponent[s-1];
    end
  end

  // Stage 1, aligned pair
  logic signed [ HM_W-1:0] s1_new_i;
  logic signed [ HM_W-1:0] s1_new_q;
  logic signed [OLD_W-1:0] s1_old_i;
  logic signed [OLD_W-1:0] s1_old_q;

  always_ff @(posedge clk) begin
    s1_new_i <= pair_new_i;
    s1_new_q <= pair_new_q;
    s1_old_i <= align_old(pair_old_i, old_distance);
    s1_old_q <= align_old(pair_old_q, old_distance);
  end

  // Stage 2, products
  logic [2*HM_W-1:0] s2_new_ii;
  logic [2*HM_W-1:0] s2_new_qq;
  logic [2*OLD_W-1:0] s2_old_ii;
  logic [2*OLD_W-1:0] s2_old_qq;
  logic signed [HM_W+OLD_W-1:0] s2_cross_ii;
  logic signed [HM_W+OLD_W-1:0] s2_cross_qq;
  logic signed [HM_W+OLD_W-1:0] s2_cross_qi;
  logic signed [HM_W+OLD_W-1:0] s2_cross_iq;

  always_ff @(posedge clk) begin
    s2_new_ii   <= (2 * HM_W)'(s1_new_i * s1_new_i);
    s2_new_qq   <= (2 * HM_W)'(s1_new_q * s1_new_q);
    s2_old_ii   <= (2 * OLD_W)'(s1_old_i * s1_old_i);
    s2_old_qq   <= (2 * OLD_W)'(s1_old_q * s1_old_q);
    s2_cross_ii <= s1_new_i * s1_old_i;
    s2_cross_qq <= s1_new_q * s1_old_q;
    s2_cross_qi <= s1_new_q * s1_old_i;
    s2_cross_iq <= s1_new_i * s1_old_q;
  end

  // Stage 3, |Y|^2, |S|^2 and Y conj(S)
  localparam int CROSS_W = HM_W + OLD_W + 1;
  localparam int TOTAL_W = 2 * OLD_W + 2;

  logic        [   2*HM_W:0] s3_new_power;
  logic        [  2*OLD_W:0] s3_old_power;
  logic signed [CROSS_W-1:0] s3_cross_re;
  logic signed [CROSS_W-1:0] s3_cross_im;

  always_ff @(posedge clk) begin
    s3_new_power <= (2 * HM_W + 1)'(s2_new_ii) + (2 * HM_W + 1)'(s2_new_qq);
    s3_old_power <= (2 * OLD_W + 1)'(s2_old_ii) + (2 * OLD_W + 1)'(s2_old_qq);
    s3_cross_re  <= CROSS_W'(s2_cross_ii) + CROSS_W'(s2_cross_qq);
    s3_cross_im  <= CROSS_W'(s2_cross_qi) - CROSS_W'(s2_cross_iq);
  end

  // Stage 4, pilot term of T, everything widened to the accumulator
  logic        [WIDE_W-1:0] s4_total;
  logic signed [WIDE_W-1:0] s4_cross_re;
  logic signed [WIDE_W-1:0] s4_cross_im;

  always_ff @(posedge clk) begin
    s4_total    <= WIDE_W'(TOTAL_W'(s3_new_power) + TOTAL_W'(s3_old_power));
    s4_cross_re <= WIDE_W'(s3_cross_re);
    s4_cross_im <= WIDE_W'(s3_cross_im);
  end

  // ---------------------------------------------------------------------------
  // Accumulators, lower half in stage 5 and upper half in stage 6
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HALF_W-1:0] total;
    logic [HALF_W-1:0] cross_re;
    logic [HALF_W-1:0] cross_im;
  } half_t;

  half_t low[BRANCHES];
  half_t high[BRANCHES];
  logic [BRANCHES-1:0][COUNT_W-1:0] pilots;
  logic [BRANCHES-1:0][HEXP_W-1:0] pass_exponent;

  logic [2:0] s5_carry;
  half_t s5_high;
  logic [HALF_W:0] sum_total;
  logic [HALF_W:0] sum_re;
  logic [HALF_W:0] sum_im;

  always_comb begin
    sum_total = (HALF_W + 1)'(low[acc_branch[4]].total) + (HALF_W + 1)'(s4_total[HALF_W-1:0]);
    sum_re = (HALF_W + 1)'(low[acc_branch[4]].cross_re) + (HALF_W + 1)'(s4_cross_re[HALF_W-1:0]);
    sum_im = (HALF_W + 1)'(low[acc_branch[4]].cross_im) + (HALF_W + 1)'(s4_cross_im[HALF_W-1:0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || pass_start) begin
      for (int b = 0; b < BRANCHES; b++) begin
        low[b]    <= '0;
        high[b]   <= '0;
        pilots[b] <= '0;
      end
    end else begin
      if (acc_valid[4]) begin
        low[acc_branch[4]] <= '{
            total: sum_total[HALF_W-1:0],
            cross_re: sum_re[HALF_W-1:0],
            cross_im: sum_im[HALF_W-1:0]
        };
        pilots[acc_branch[4]] <= pilots[acc_branch[4]] + 1'b1;
      end
      if (acc_valid[5]) begin
        high[acc_branch[5]] <= '{
            total: high[acc_branch[5]].total + s5_high.total + HALF_W'(s5_carry[2]),
            cross_re: high[acc_branch[5]].cross_re + s5_high.cross_re + HALF_W'(s5_carry[1]),
            cross_im: high[acc_branch[5]].cross_im + s5_high.cross_im + HALF_W'(s5_carry[0])
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    s5_carry <= {sum_total[HALF_W], sum_re[HALF_W], sum_im[HALF_W]};
    s5_high <= '{
        total: s4_total[WIDE_W-1:HALF_W],
        cross_re: s4_cross_re[WIDE_W-1:HALF_W],
        cross_im: s4_cross_im[WIDE_W-1:HALF_W]
    };
    if (acc_valid[4]) begin
      pass_exponent[acc_branch[4]] <= acc_exponent[4];
    end
  end

  // ---------------------------------------------------------------------------
  // Weight update, one branch at a time
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    IDLE,
    DRAIN,
    PICK,
    NORMALIZE,
    SHIFT,
    HALF_PLANE,
    VECTOR,
    GAIN,
    RESIDUAL,
    RESIDUAL_NORM,
    OUTLIER_PRODUCT,
    OUTLIER_LIMIT,
    OUTLIER_TEST,
    SMOOTH_ALIGN,
    SMOOTH_SUM,
    SMOOTH_NORM,
    SEED,
    SEED_LOOKUP,
    NEWTON_PRODUCT,
    NEWTON_ERROR,
    NEWTON_CORRECT,
    NEWTON_SUM,
    WEIGHT_PRODUCT,
    WEIGHT_NORM
  } step_e;

  step_e                                   step;
  logic        [BRANCHES-1:0]              todo;
  logic        [BRANCH_W-1:0]              branch;
  logic        [  ITER_W-1:0]              iteration;
  logic        [  WIDE_W-1:0]              total;
  logic signed [  WIDE_W-1:0]              cross_re;
  logic signed [  WIDE_W-1:0]              cross_im;
  logic        [         5:0]              norm_shift;
  logic        [    TN_W-1:0]              total_norm;
  vec_t                                    vec_x;
  vec_t                                    vec_y;
  vec_t                                    gain_sum;
  vec_t                                    residual;
  rexp_t                                   base_exponent;
  rexp_t                                   pilot_exponent;
  logic        [    RM_W-1:0]              res_mantissa;
  rexp_t                                   res_exponent;
  logic        [BRANCHES-1:0][   RM_W-1:0] smooth_mantissa;
  rexp_t                                   smooth_exponent   [BRANCHES];
  logic        [BRANCHES-1:0][   NS_W-1:0] smooth_count;
  logic        [    RM_W-1:0]              aligned_old;
  logic        [    RM_W-1:0]              aligned_new;
  rexp_t                                   aligned_exponent;
  logic        [    RM_W-1:0]              mixed;
  logic        [     M_W-1:0]              recip_mantissa;
  rexp_t                                   recip_exponent;
  logic        [     M_W-1:0]              count_norm;
  logic        [         5:0]              count_length;
  logic        [     R_W-1:0]              seed;
  logic        [     R_W-1:0]              seed_q;
  logic        [ M_W+R_W-1:0]              newton_product;
  logic signed [     R_W-1:0]              newton_error;
  logic signed [     2*R_W:0]              newton_correction;
  logic        [     R_W-1:0]              recip;
  logic        [ M_W+R_W-1:0]              weight_product;
  logic                                    acc_busy;
  logic        [BRANCH_W-1:0]              next_branch;
  logic        [         5:0]              total_length;
  logic        [         5:0]              residual_length;
  logic        [         5:0]              mixed_length;
  logic        [         5:0]              product_length;
  rexp_t                                   exponent_gap;
  logic                                    shift_old;
  logic        [BRANCHES-1:0][TAKEN_W-1:0] taken;
  logic        [   TAKEN_W:0]              take_index;
  logic        [   TAKEN_W:0]              gain_index;
  logic        [         1:0]              gain_shift;
  logic        [BRANCHES-1:0][        2:0] outlier_row;
  logic        [   2*M_W-1:0]              outlier_product;
  rexp_t                                   outlier_exponent;
  logic        [ LIMIT_W-1:0]              outlier_limit;

  assign acc_busy = |acc_valid;

  // Filter gain 2^-k of this measurement, loaded again at measurement P + 1
  assign take_index = (TAKEN_W + 1)'(taken[branch]) + 1'b1;
  assign gain_index = (take_index > (TAKEN_W + 1)'(period)) ? take_index - (TAKEN_W + 1)'(period)
                                                            : take_index;

  // One store LSB squared in the units of the residual
  vec_t residual_floor;

  assign residual_floor = (norm_shift >= 6'(GUARD)) ? vec_t'(1) : vec_t'(1) <<< (6'(GUARD) - norm_shift);

  always_comb begin
    next_branch = '0;
    for (int b = BRANCHES - 1; b >= 0; b--) begin
      if (todo[b]) begin
        next_branch = BRANCH_W'(b);
      end
    end
  end

  assign total_length    = bit_length(total);
  assign residual_length = bit_length(WIDE_W'(residual));
  assign mixed_length    = bit_length(WIDE_W'(mixed));
  assign product_length  = bit_length(WIDE_W'(weight_product));

  jcs_eq_recip_rom u_rom (
      .index(recip_mantissa[M_W-2-:7]),
      .seed (seed)
  );

  // 2^31 - m * seed is within 2^23, so it is kept at 2^-8 resolution
  logic signed [M_W+R_W:0] newton_difference;

  assign newton_difference = (M_W + R_W + 1)'(33'h0_8000_0000) - $signed({1'b0, newton_product});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      step            <= IDLE;
      todo            <= '0;
      measured        <= '0;
      iteration       <= '0;
      weight_mantissa <= '0;
      weight_exponent <= '0;
      taken           <= '0;
      outlier_row     <= '0;
    end else begin
      measured <= measured & ~clear;
      for (int b = 0; b < BRANCHES; b++) begin
        if (clear[b]) begin
          taken[b]       <= '0;
          outlier_row[b] <= '0;
        end
      end
      case (step)
        IDLE: begin
          if (update && (update_branches != '0)) begin
            todo <= update_branches;
            step <= DRAIN;
          end
        end
        DRAIN: begin
          if (!acc_busy) begin
            step <= PICK;
          end
        end
        PICK: begin
          if (todo == '0) begin
            step <= IDLE;
          end else begin
            branch <= next_branch;
            todo[next_branch] <= 1'b0;
            // A pass without pilots measures nothing
            step <= (pilots[next_branch] == '0) ? PICK : NORMALIZE;
          end
        end
        NORMALIZE: begin
          norm_shift <= (total_length > 6'(TN_W)) ? total_length - 6'(TN_W) : '0;
          if (gain_index >= (TAKEN_W + 1)'(8)) begin
            gain_shift <= 2'd3;
          end else if (gain_index >= (TAKEN_W + 1)'(4)) begin
            gain_shift <= 2'd2;
          end else if (gain_index >= (TAKEN_W + 1)'(2)) begin
            gain_shift <= 2'd1;
          end else begin
            gain_shift <= 2'd0;
          end
          step <= SHIFT;
        end
        SHIFT: begin
          total_norm <= TN_W'(total >> norm_shift);
          vec_x <= vec_t'(cross_re >>> norm_shift) <<< GUARD;
          vec_y <= vec_t'(cross_im >>> norm_shift) <<< GUARD;
          base_exponent <= rexp_t'(pilot_exponent) + rexp_t'(pilot_exponent) + rexp_t'(norm_shift)
                         - rexp_t'(GUARD);
          step <= HALF_PLANE;
        end
        // C is turned into the right half-plane first, which keeps |C|
        HALF_PLANE: begin
          if (vec_x[V_W-1]) begin
            vec_x <= -vec_x;
            vec_y <= -vec_y;
          end
          iteration <= '0;
          step      <= VECTOR;
        end
        VECTOR: begin
          if (!vec_y[V_W-1]) begin
            vec_x <= vec_x + (vec_y >>> iteration);
            vec_y <= vec_y - (vec_x >>> iteration);
          end else begin
            vec_x <= vec_x - (vec_y >>> iteration);
            vec_y <= vec_y + (vec_x >>> iteration);
          end
          iteration <= iteration + 1'b1;
          if (iteration == ITER_W'(ITER - 1)) begin
            iteration <= '0;
            gain_sum  <= '0;
            step      <= GAIN;
          end
        end
        GAIN: begin
          if (GAIN_MINUS[GAIN_N-1-int'(iteration[3:0])]) begin
            gain_sum <= gain_sum - (vec_x >>> GAIN_SHIFT[iteration[3:0]]);
          end else begin
            gain_sum <= gain_sum + (vec_x >>> GAIN_SHIFT[iteration[3:0]]);
          end
          iteration <= iteration + 1'b1;
          if (iteration == ITER_W'(GAIN_N - 1)) begin
            step <= RESIDUAL;
          end
        end
        RESIDUAL: begin
          residual <= (vec_t'(total_norm) <<< GUARD) - gain_sum;
          step     <= RESIDUAL_NORM;
        end
        RESIDUAL_NORM: begin
          // R is at least one store LSB squared
          if (residual < residual_floor) begin
            res_mantissa <= RM_W'(1) << (RM_W - 1);
            res_exponent <= rexp_t'(pilot_exponent) + rexp_t'(pilot_exponent) - rexp_t'(RM_W - 1);
          end else if (residual_length >= 6'(RM_W)) begin
            res_mantissa <= RM_W'(residual >> (residual_length - 6'(RM_W)));
            res_exponent <= base_exponent + rexp_t'(residual_length) - rexp_t'(RM_W);
          end else begin
            res_mantissa <= RM_W'(residual << (6'(RM_W) - residual_length));
            res_exponent <= base_exponent + rexp_t'(residual_length) - rexp_t'(RM_W);
          end
          step <= measured[branch] ? OUTLIER_PRODUCT : SMOOTH_ALIGN;
        end
        // R w > 16 Np marks a pass that compares pilots across a step of the
        // channel rather than noise
        OUTLIER_PRODUCT: begin
          outlier_product <= res_mantissa[RM_W-1-:M_W] * weight_mantissa[branch];
          outlier_exponent <= res_exponent + rexp_t'(RM_W - M_W - 15)
                            + rexp_t'(weight_exponent[branch]);
          step <= OUTLIER_LIMIT;
        end
        OUTLIER_LIMIT: begin
          outlier_limit <= outlier_bound(NS_W'(pilots[branch]) << 4, outlier_exponent);
          step          <= OUTLIER_TEST;
        end
        OUTLIER_TEST: begin
          if (!outlier_limit[LIMIT_W-1] && (LIMIT_W'(outlier_product) > outlier_limit)) begin
            if (outlier_row[branch] < 3'(period)) begin
              outlier_row[branch] <= outlier_row[branch] + 1'b1;
              step                <= PICK;
            end else begin
              // A residual that stays high past the store refill is noise
              outlier_row[branch] <= '0;
              taken[branch]       <= '0;
              gain_shift          <= 2'd0;
              step                <= SMOOTH_ALIGN;
            end
          end else begin
            outlier_row[branch] <= '0;
            step                <= SMOOTH_ALIGN;
          end
        end
        SMOOTH_ALIGN: begin
          if (!measured[branch] || (gain_shift == 2'd0)) begin
            smooth_mantissa[branch] <= res_mantissa;
            smooth_exponent[branch] <= res_exponent;
            smooth_count[branch]    <= NS_W'(pilots[branch]) << 8;
            step                    <= SEED;
          end else begin
            shift_old <= (res_exponent >= smooth_exponent[branch]);
            exponent_gap     <= (res_exponent >= smooth_exponent[branch])
                              ? res_exponent - smooth_exponent[branch]
                              : smooth_exponent[branch] - res_exponent;
            aligned_new <= res_mantissa;
            aligned_old <= smooth_mantissa[branch];
            aligned_exponent <= (res_exponent >= smooth_exponent[branch]) ? res_exponent
                                                                          : smooth_exponent[branch];
            step <= SMOOTH_SUM;
          end
        end
        SMOOTH_SUM: begin
          logic [RM_W-1:0] old_part;
          logic [RM_W-1:0] new_part;
          old_part = aligned_old;
          new_part = aligned_new;
          if (shift_old) begin
            old_part = (exponent_gap >= rexp_t'(RM_W)) ? '0 : aligned_old >> exponent_gap;
          end else begin
            new_part = (exponent_gap >= rexp_t'(RM_W)) ? '0 : aligned_new >> exponent_gap;
          end
          mixed <= old_part - (old_part >> gain_shift) + (new_part >> gain_shift);
          smooth_count[branch] <= smooth_count[branch] - (smooth_count[branch] >> gain_shift)
                                + (NS_W'(pilots[branch]) << (4'd8 - 4'(gain_shift)));
          step <= SMOOTH_NORM;
        end
        SMOOTH_NORM: begin
          smooth_mantissa[branch] <= RM_W'(mixed << (6'(RM_W) - mixed_length));
          smooth_exponent[branch] <= aligned_exponent - rexp_t'(RM_W) + rexp_t'(mixed_length);
          step                    <= SEED;
        end
        SEED: begin
          step <= SEED_LOOKUP;
        end
        SEED_LOOKUP: begin
          step <= NEWTON_PRODUCT;
        end
        NEWTON_PRODUCT: begin
          newton_product <= recip_mantissa * seed_q;
          step           <= NEWTON_ERROR;
        end
        NEWTON_ERROR: begin
          newton_error <= R_W'(newton_difference >>> 8);
          step         <= NEWTON_CORRECT;
        end
        NEWTON_CORRECT: begin
          newton_correction <= $signed({1'b0, seed_q}) * newton_error;
          step              <= NEWTON_SUM;
        end
        NEWTON_SUM: begin
          recip <= seed_q + R_W'(newton_correction >>> 23);
          step  <= WEIGHT_PRODUCT;
        end
        WEIGHT_PRODUCT: begin
          weight_product <= count_norm * recip;
          step           <= WEIGHT_NORM;
        end
        WEIGHT_NORM: begin
          weight_mantissa[branch] <= WM_W'(weight_product >> (product_length - 6'(WM_W)));
          weight_exponent[branch] <= WX_W'(rexp_t'(product_length) + rexp_t'(count_length)
                                         - recip_exponent - rexp_t'(55));
          measured[branch] <= 1'b1;
          if (taken[branch] != '1) begin
            taken[branch] <= taken[branch] + 1'b1;
          end
          step <= PICK;
        end
        default: step <= IDLE;
      endcase
    end
  end

  // Operands of the branch in work
  always_ff @(posedge clk) begin
    if (step == PICK) begin
      total          <= {high[next_branch].total, low[next_branch].total};
      cross_re       <= {high[next_branch].cross_re, low[next_branch].cross_re};
      cross_im       <= {high[next_branch].cross_im, low[next_branch].cross_im};
      pilot_exponent <= rexp_t'(pass_exponent[next_branch]);
    end
  end

  // Reciprocal operands, from the smoothed values
  logic [5:0] smooth_count_length;

  assign smooth_count_length = bit_length(WIDE_W'(smooth_count[branch]));

  always_ff @(posedge clk) begin
    if (step == SEED) begin
      recip_mantissa <= smooth_mantissa[branch][RM_W-1-:M_W];
      recip_exponent <= smooth_exponent[branch] + rexp_t'(RM_W - M_W);
      count_length   <= smooth_count_length;
      if (smooth_count_length >= 6'(M_W)) begin
        count_norm <= M_W'(smooth_count[branch] >> (smooth_count_length - 6'(M_W)));
      end else begin
        count_norm <= M_W'(smooth_count[branch] << (6'(M_W) - smooth_count_length));
      end
    end
    seed_q <= seed;
  end

  assign busy = (step != IDLE) || acc_busy;

endmodule
