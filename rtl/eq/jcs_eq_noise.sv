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

  // ---------------------------------------------------------------------------
  // Pilot terms, three product phases per pilot on three multipliers
  // ---------------------------------------------------------------------------
  typedef logic signed [OLD_W-1:0] factor_t;

  typedef struct packed {
    logic [BRANCH_W-1:0]     branch;
    logic [HEXP_W-1:0]       exponent;
    logic signed [HM_W-1:0]  new_i;
    logic signed [HM_W-1:0]  new_q;
    logic signed [OLD_W-1:0] old_i;
    logic signed [OLD_W-1:0] old_q;
  } pair_t;

  typedef enum logic [1:0] {
    PHASE_SQUARE,
    PHASE_REAL,
    PHASE_IMAG
  } phase_e;

  // Stage 1, aligned pair
  logic  s1_valid;
  pair_t s1_pair;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_pair <= '{
        branch: pair_branch,
        exponent: pair_new_exponent,
        new_i: pair_new_i,
        new_q: pair_new_q,
        old_i: align_old(pair_old_i, old_distance),
        old_q: align_old(pair_old_q, old_distance)
    };
  end

  // Operands of the weight update
  logic    operand_load;
  factor_t operand_a;
  factor_t operand_b;

  // Pilot in work and one held behind it. Variant D brings the pilots of both
  // branches of a carrier back to back, and the next pilot follows at least
  // six beats after the first because the pilot shift is at least 3, so one
  // held pilot is enough (the bound checker asserts it).
  logic   work_valid;
  logic   work_next;
  pair_t  work;
  phase_e phase;
  logic   held_valid;
  pair_t  held;

  assign work_next = !work_valid || (phase == PHASE_IMAG);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      work_valid <= 1'b0;
      held_valid <= 1'b0;
      phase      <= PHASE_IMAG;
    end else if (work_next) begin
      work_valid <= held_valid || s1_valid;
      held_valid <= held_valid && s1_valid;
      phase      <= (held_valid || s1_valid) ? PHASE_SQUARE : PHASE_IMAG;
    end else begin
      held_valid <= held_valid || s1_valid;
      phase      <= phase_e'(phase + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (work_next && (held_valid || s1_valid)) begin
      work <= held_valid ? held : s1_pair;
    end else if (operand_load) begin
      work.old_i <= operand_a;
      work.old_q <= operand_b;
    end
    if (s1_valid && (held_valid || !work_next)) begin
      held <= s1_pair;
    end
  end

  // Phase     product 0    product 1    product 2
  // square    Yi Yi        Yq Yq        Si Si
  // real      Yi Si        Yq Sq        Sq Sq
  // imag      Yi Sq        Yq Si        Si Sq
  // The weight update runs while no pilot is in work, with the phase at imag,
  // and uses product 2 for its own products with the operands in Si and Sq.
  factor_t factor_0;
  factor_t factor_1;
  factor_t factor_2;
  factor_t factor_3;

  always_comb begin
    case (phase)
      PHASE_SQUARE: begin
        factor_0 = factor_t'(work.new_i);
        factor_1 = factor_t'(work.new_q);
        factor_2 = work.old_i;
        factor_3 = work.old_i;
      end
      PHASE_REAL: begin
        factor_0 = work.old_i;
        factor_1 = work.old_q;
        factor_2 = work.old_q;
        factor_3 = work.old_q;
      end
      default: begin
        factor_0 = work.old_q;
        factor_1 = work.old_i;
        factor_2 = work.old_i;
        factor_3 = work.old_q;
      end
    endcase
  end

  localparam int PROD_W = HM_W + OLD_W;
  localparam int SQUARE_W = 2 * OLD_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int TERM_W = SQUARE_W + 2;

  logic [5:2] term_valid;
  logic [BRANCH_W-1:0] term_branch[5:2];
  logic [HEXP_W-1:0] term_exponent[4:2];
  phase_e term_phase[4:2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      term_valid <= '0;
    end else begin
      term_valid <= {term_valid[4:2], work_valid};
    end
  end

  always_ff @(posedge clk) begin
    term_branch[2]   <= work.branch;
    term_exponent[2] <= work.exponent;
    term_phase[2]    <= phase;
    for (int s = 3; s <= 4; s++) begin
      term_exponent[s] <= term_exponent[s-1];
      term_phase[s]    <= term_phase[s-1];
    end
    for (int s = 3; s <= 5; s++) begin
      term_branch[s] <= term_branch[s-1];
    end
  end

  // Stage 2, products
  logic signed [  PROD_W-1:0] s2_product_0;
  logic signed [  PROD_W-1:0] s2_product_1;
  logic signed [SQUARE_W-1:0] s2_product_2;

  always_ff @(posedge clk) begin
    s2_product_0 <= work.new_i * factor_0;
    s2_product_1 <= work.new_q * factor_1;
    s2_product_2 <= factor_2 * factor_3;
  end

  // Stage 3, product pair and square
  logic signed [   SUM_W-1:0] s3_pair;
  logic signed [SQUARE_W-1:0] s3_square;

  always_ff @(posedge clk) begin
    if (term_phase[2] == PHASE_IMAG) begin
      s3_pair   <= SUM_W'(s2_product_1) - SUM_W'(s2_product_0);
      s3_square <= '0;
    end else begin
      s3_pair   <= SUM_W'(s2_product_0) + SUM_W'(s2_product_1);
      s3_square <= s2_product_2;
    end
  end

  // Stage 4, phase term of T, Re C and Im C, widened to the accumulator
  logic        [WIDE_W-1:0] s4_total;
  logic signed [WIDE_W-1:0] s4_cross_re;
  logic signed [WIDE_W-1:0] s4_cross_im;
  logic signed [TERM_W-1:0] square_pair;

  assign square_pair = (term_phase[3] == PHASE_SQUARE) ? TERM_W'(s3_pair) : '0;

  always_ff @(posedge clk) begin
    s4_total    <= WIDE_W'(square_pair + TERM_W'(s3_square));
    s4_cross_re <= (term_phase[3] == PHASE_REAL) ? WIDE_W'(s3_pair) : '0;
    s4_cross_im <= (term_phase[3] == PHASE_IMAG) ? WIDE_W'(s3_pair) : '0;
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
    sum_total = (HALF_W + 1)'(low[term_branch[4]].total) + (HALF_W + 1)'(s4_total[HALF_W-1:0]);
    sum_re = (HALF_W + 1)'(low[term_branch[4]].cross_re) + (HALF_W + 1)'(s4_cross_re[HALF_W-1:0]);
    sum_im = (HALF_W + 1)'(low[term_branch[4]].cross_im) + (HALF_W + 1)'(s4_cross_im[HALF_W-1:0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || pass_start) begin
      for (int b = 0; b < BRANCHES; b++) begin
        low[b]    <= '0;
        high[b]   <= '0;
        pilots[b] <= '0;
      end
    end else begin
      if (term_valid[4]) begin
        low[term_branch[4]] <= '{
            total: sum_total[HALF_W-1:0],
            cross_re: sum_re[HALF_W-1:0],
            cross_im: sum_im[HALF_W-1:0]
        };
        if (term_phase[4] == PHASE_SQUARE) begin
          pilots[term_branch[4]] <= pilots[term_branch[4]] + 1'b1;
        end
      end
      if (term_valid[5]) begin
        high[term_branch[5]] <= '{
            total: high[term_branch[5]].total + s5_high.total + HALF_W'(s5_carry[2]),
            cross_re: high[term_branch[5]].cross_re + s5_high.cross_re + HALF_W'(s5_carry[1]),
            cross_im: high[term_branch[5]].cross_im + s5_high.cross_im + HALF_W'(s5_carry[0])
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
    if (term_valid[4]) begin
      pass_exponent[term_branch[4]] <= term_exponent[4];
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
  vec_t                                    x_shifted;
  vec_t                                    y_next;
  logic        [         4:0]              x_shift;
  logic                                    y_subtract;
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
  logic signed [     2*R_W:0]              product;
  logic        [ M_W+R_W-1:0]              newton_product;
  logic signed [     2*R_W:0]              newton_correction;
  logic signed [     R_W-1:0]              newton_error;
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
  logic        [BRANCHES-1:0][   RM_W-1:0] row_mantissa;
  rexp_t                                   row_exponent      [BRANCHES];
  logic                                    row_drop;

  // The gain steps sum K x / 2 in vec_y, through the shifter and adder of the
  // vectoring steps
  assign x_shift = (step == GAIN) ? GAIN_SHIFT[iteration[3:0]] : iteration;
  assign x_shifted = vec_x >>> x_shift;
  assign y_subtract = (step == GAIN) ? GAIN_MINUS[GAIN_N-1-int'(iteration[3:0])] : !vec_y[V_W-1];
  assign y_next = y_subtract ? vec_y - x_shifted : vec_y + x_shifted;

  assign acc_busy = s1_valid || held_valid || work_valid || (term_valid != '0);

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

  assign total_length      = bit_length(total);
  assign residual_length   = bit_length(WIDE_W'(residual));
  assign mixed_length      = bit_length(WIDE_W'(mixed));
  assign product_length    = bit_length(WIDE_W'(weight_product));

  // Products of the outlier test, the Newton step and the weight, each with
  // its operands loaded one step ahead
  assign product           = (2 * R_W + 1)'(s2_product_2);
  assign outlier_product   = product[2*M_W-1:0];
  assign newton_product    = product[M_W+R_W-1:0];
  assign newton_correction = product[2*R_W:0];
  assign weight_product    = product[M_W+R_W-1:0];

  always_comb begin
    operand_load = 1'b1;
    case (step)
      OUTLIER_PRODUCT: begin
        operand_a = factor_t'(res_mantissa[RM_W-1-:M_W]);
        operand_b = factor_t'(weight_mantissa[branch]);
      end
      SEED_LOOKUP: begin
        operand_a = factor_t'(recip_mantissa);
        operand_b = factor_t'(seed);
      end
      NEWTON_ERROR: begin
        operand_a = factor_t'(seed_q);
        operand_b = factor_t'(newton_error);
      end
      NEWTON_SUM: begin
        operand_a = factor_t'(count_norm);
        operand_b = factor_t'(recip);
      end
      default: begin
        operand_load = 1'b0;
        operand_a    = factor_t'(count_norm);
        operand_b    = factor_t'(recip);
      end
    endcase
  end

  jcs_eq_recip_rom u_rom (
      .index(recip_mantissa[M_W-2-:7]),
      .seed (seed)
  );

  // 2^31 - m * seed is within 2^23, so it is kept at 2^-8 resolution
  logic signed [M_W+R_W:0] newton_difference;

  assign newton_difference = (M_W + R_W + 1)'(33'h0_8000_0000) - $signed({1'b0, newton_product});
  assign newton_error      = R_W'(newton_difference >>> 8);
  assign recip             = seed_q + R_W'(newton_correction >>> 23);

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
          iteration  <= (total_length > 6'(TN_W)) ? ITER_W'(total_length - 6'(TN_W)) : '0;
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
        // One bit per cycle, to avoid three 48-bit shifters
        SHIFT: begin
          if (iteration != '0) begin
            iteration <= iteration - 1'b1;
          end else begin
            total_norm <= TN_W'(total);
            vec_x <= vec_t'(cross_re) <<< GUARD;
            vec_y <= vec_t'(cross_im) <<< GUARD;
            base_exponent <= rexp_t'(pilot_exponent) + rexp_t'(pilot_exponent)
                           + rexp_t'(norm_shift) - rexp_t'(GUARD);
            step <= HALF_PLANE;
          end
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
          end else begin
            vec_x <= vec_x - (vec_y >>> iteration);
          end
          vec_y <= y_next;
          iteration <= iteration + 1'b1;
          if (iteration == ITER_W'(ITER - 1)) begin
            iteration <= '0;
            vec_y     <= '0;
            step      <= GAIN;
          end
        end
        GAIN: begin
          vec_y <= y_next;
          iteration <= iteration + 1'b1;
          if (iteration == ITER_W'(GAIN_N - 1)) begin
            step <= RESIDUAL;
          end
        end
        RESIDUAL: begin
          residual <= (vec_t'(total_norm) <<< GUARD) - vec_y;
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
          outlier_exponent <= res_exponent + rexp_t'(RM_W - M_W - 15)
                            + rexp_t'(weight_exponent[branch]);
          step <= OUTLIER_LIMIT;
        end
        // R below 1/16 of the last outlier of the row has another cause
        OUTLIER_LIMIT: begin
          outlier_limit <= outlier_bound(NS_W'(pilots[branch]) << 4, outlier_exponent);
          row_drop <= (outlier_row[branch] != '0)
                   && ((res_exponent + rexp_t'(4) < row_exponent[branch])
                   || ((res_exponent + rexp_t'(4) == row_exponent[branch])
                   && (res_mantissa < row_mantissa[branch])));
          step <= OUTLIER_TEST;
        end
        OUTLIER_TEST: begin
          if (!outlier_limit[LIMIT_W-1] && (LIMIT_W'(outlier_product) > outlier_limit)) begin
            row_mantissa[branch] <= res_mantissa;
            row_exponent[branch] <= res_exponent;
            if (row_drop) begin
              // The transient of the loops after a step starts a row of its own
              outlier_row[branch] <= 3'd1;
              step                <= PICK;
            end else if (outlier_row[branch] <= 3'(period)) begin
              outlier_row[branch] <= outlier_row[branch] + 1'b1;
              step                <= PICK;
            end else begin
              // A step inside a window mixes that window's own pilots, so a
              // step leaves up to P + 1 outliers. A residual that stays high
              // past them is noise.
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
          step <= NEWTON_ERROR;
        end
        NEWTON_ERROR: begin
          step <= NEWTON_CORRECT;
        end
        NEWTON_CORRECT: begin
          step <= NEWTON_SUM;
        end
        NEWTON_SUM: begin
          step <= WEIGHT_PRODUCT;
        end
        WEIGHT_PRODUCT: begin
          step <= WEIGHT_NORM;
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
    end else if ((step == SHIFT) && (iteration != '0)) begin
      total    <= total >> 1;
      cross_re <= cross_re >>> 1;
      cross_im <= cross_im >>> 1;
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
