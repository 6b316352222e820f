// =============================================================================
// jcs_loop_calc.sv : per-symbol timing and carrier controller datapath
// =============================================================================
module jcs_loop_calc
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic start,
    input  logic clear,        // TRACK entry and SEARCH
    input  logic timing_en,
    input  logic carrier_en,
    input  logic carrier_fit,  // carrier error within the lock threshold
    input  logic landing,      // window after the integer-offset landing
    input  logic hold,         // guard centering frozen
    output logic busy,
    output logic done,

    // Symbol parameters and gains
    input mode_e         mode,
    input guard_e        guard,
    input gains_t        gains,
    input logic   [ 1:0] delay,
    input logic   [15:0] terr_thr,

    // Measurements of the symbol
    input logic        [  SYM_W-1:0] symbol,
    input logic signed [ TERR_W-1:0] terr,
    input logic signed [  ANG_W-1:0] cerr,
    input logic                      prof_ok,
    input logic signed [SHIFT_W-1:0] prof_first,
    input logic signed [SHIFT_W-1:0] prof_last,

    // Actuators in effect and corrections applied at the last boundaries
    input logic signed [TERR_W-1:0] r_now,
    input logic signed [TERR_W-1:0] r_newest,   // r_now or a result waiting for its boundary
    input logic signed [RATE_W-1:0] rate_now,
    input logic signed [ NCO_W-1:0] nco_now,
    input logic signed [      24:0] applied_0,  // a(n)
    input logic signed [      24:0] applied_1,  // a(n-1)
    input logic signed [      25:0] moved_0,    // c(n)
    input logic signed [      25:0] moved_1,    // c(n-1)
    input logic signed [      25:0] moved_2,    // c(n-2)

    // Results
    output logic                      cmd_ok,
    output logic signed [SHIFT_W-1:0] shift,
    output logic signed [ STEP_W-1:0] step,
    output logic signed [ TERR_W-1:0] r_next,
    output logic                      guard_far,
    output logic                      prof_seen,
    output logic signed [ TERR_W-1:0] predicted,
    output logic                      jump,
    output logic                      rate_ok,
    output logic signed [ RATE_W-1:0] rate_next,
    output logic                      nco_ok,
    output logic signed [  NCO_W-1:0] nco_next
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int MUL_W = 32;
  localparam int E_W = 26;  // error sums, Q.12 samples
  localparam int O_W = 28;  // open-loop slope before limiting
  localparam int HIST_W = 15;  // limited slope, Q2.12 samples per symbol
  localparam int SUM_W = 19;
  localparam int MA_LEN = 16;
  localparam int MA_PTR_W = 4;
  localparam int F4_W = 24;  // carrier error, NCO LSB with 4 fraction bits
  localparam int DRIFT_W = RATE_W + 6;  // rate times (N + Ng) / N

  localparam int GAIN_FRAC = 14;  // every gain is unsigned Q2.14
  localparam int RECIP_FRAC = 15;
  localparam int CARRIER_FRAC = 18;

  localparam logic signed [E_W-1:0] OUTLIER = E_W'(4096);
  localparam logic signed [E_W-1:0] JUMP = E_W'(8 * 4096);
  localparam logic [GAIN_W-1:0] UNITY = GAIN_W'(1 << 14);
  localparam logic signed [E_W-1:0] SLOPE_MAX = E_W'(8192);
  localparam logic signed [MUL_W-1:0] U_MAX = MUL_W'(2047 * 4096);
  localparam logic signed [MUL_W-1:0] U_MIN = -MUL_W'(2048 * 4096);
  localparam logic signed [MUL_W-1:0] TERR_MAX = MUL_W'((1 << (TERR_W - 1)) - 1);
  localparam logic signed [MUL_W-1:0] TERR_MIN = -MUL_W'(1 << (TERR_W - 1));
  localparam logic signed [MUL_W-1:0] RATE_MAX = MUL_W'((1 << (RATE_W - 1)) - 1);
  localparam logic signed [MUL_W-1:0] RATE_MIN = -MUL_W'(1 << (RATE_W - 1));

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  // 2^15 / (1 + Ng/N)
  function automatic logic [GAIN_W-1:0] period_recip(guard_e g);
    case (g)
      GUARD_1_4:  return GAIN_W'(26214);
      GUARD_1_8:  return GAIN_W'(29127);
      GUARD_1_16: return GAIN_W'(30840);
      default:    return GAIN_W'(31775);
    endcase
  endfunction

  // 2^15 / count
  function automatic logic [GAIN_W-1:0] count_recip(logic [4:0] count);
    case (count)
      5'd1:    return GAIN_W'(32768);
      5'd2:    return GAIN_W'(16384);
      5'd3:    return GAIN_W'(10923);
      5'd4:    return GAIN_W'(8192);
      5'd5:    return GAIN_W'(6554);
      5'd6:    return GAIN_W'(5461);
      5'd7:    return GAIN_W'(4681);
      5'd8:    return GAIN_W'(4096);
      5'd9:    return GAIN_W'(3641);
      5'd10:   return GAIN_W'(3277);
      5'd11:   return GAIN_W'(2979);
      5'd12:   return GAIN_W'(2731);
      5'd13:   return GAIN_W'(2521);
      5'd14:   return GAIN_W'(2341);
      5'd15:   return GAIN_W'(2185);
      default: return GAIN_W'(2048);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  logic                     mul_start;
  logic signed [ MUL_W-1:0] mul_operand;
  logic        [GAIN_W-1:0] mul_gain;
  logic        [       4:0] mul_shift;
  logic                     mul_done;
  logic signed [ MUL_W-1:0] product;

  jcs_loop_mul #(
      .OPERAND_W (MUL_W),
      .SHIFT_BITS(5)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .operand(mul_operand),
      .gain   (mul_gain),
      .shift  (mul_shift),
      .done   (mul_done),
      .result (product)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [5:0] {
    ST_IDLE,
    ST_PREP,
    ST_TARGET,
    ST_R_ISSUE,
    ST_R_STEP,
    ST_R_SUM,
    ST_R_CLAMP,
    ST_EP_SUM,
    ST_EP_PEND,
    ST_EP_DRIFT,
    ST_EP_SAT,
    ST_U_ISSUE,
    ST_U_FEED,
    ST_U_CLAMP,
    ST_U_SHIFT,
    ST_U_STEP,
    ST_O_DIFF,
    ST_O_MOVED,
    ST_O_DEV,
    ST_O_JUMP,
    ST_O_REJECT,
    ST_O_LIMIT,
    ST_O_ADD,
    ST_O_PUSH,
    ST_MA_ISSUE,
    ST_MA,
    ST_RS_ISSUE,
    ST_RS_NEG,
    ST_RS_SAT,
    ST_RATE_ISSUE,
    ST_RATE_SUM,
    ST_RATE_SAT,
    ST_C_ISSUE,
    ST_C_KI,
    ST_C_KP,
    ST_C_SUM,
    ST_C_FULL,
    ST_DONE,
    ST_WAIT
  } step_e;

  step_e                      step_q;
  step_e                      return_q;

  // Symbol registers
  logic                       timing_q;
  logic                       carrier_q;
  logic                       full_q;
  logic                       slope_ok;
  logic                       first;
  logic                       no_start;
  logic                       jump_now;
  logic signed [     E_W-1:0] error_abs;
  logic signed [     E_W-1:0] pending;
  logic signed [     E_W-1:0] work;
  logic signed [     E_W-1:0] r_limit;
  logic signed [     E_W-1:0] r_seen;
  logic signed [     E_W-1:0] r_from;
  logic signed [     E_W-1:0] r_move;
  logic signed [     E_W-1:0] r_goal;
  logic signed [     E_W-1:0] r_error;
  logic signed [     E_W-1:0] r_settled;
  logic signed [     E_W-1:0] r_step_max;
  logic signed [     E_W-1:0] r_step;
  logic signed [     O_W-1:0] slope;
  logic signed [     O_W-1:0] deviation;
  logic signed [   SUM_W-1:0] sum_next;
  logic signed [     E_W-1:0] moved_sel;
  logic signed [    F4_W-1:0] f4;
  logic signed [   NCO_W-1:0] nco_sum;
  logic signed [   MUL_W-1:0] u_value;
  logic signed [ DRIFT_W-1:0] drift_mix;
  logic signed [     E_W-1:0] drift_rate;
  logic signed [     E_W-1:0] residual;
  logic signed [     E_W-1:0] drift_pending;

  // State kept from symbol to symbol
  logic                       prev_ok;
  logic        [   SYM_W-1:0] prev_symbol;
  logic signed [     E_W-1:0] prev_error;
  logic signed [  HIST_W-1:0] history       [MA_LEN];
  logic        [MA_PTR_W-1:0] write_ptr;
  logic        [         4:0] count;
  logic signed [   SUM_W-1:0] sum;
  logic signed [  HIST_W-1:0] average;
  logic signed [    F4_W-1:0] f4_prev;
  logic                       carrier_first;
  logic                       carrier_wait;
  logic        [   SYM_W-1:0] carrier_from;

  logic        [         1:0] model_delay;
  logic                       carrier_early;
  logic                       carrier_go;
  assign model_delay = (delay == 2'd0) ? 2'd1 : delay;
  assign r_settled   = E_W'(signed'({1'b0, terr_thr}));
  assign r_step_max  = E_W'(1) <<< (17 + int'(mode));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step_q        <= ST_IDLE;
      return_q      <= ST_IDLE;
      done          <= 1'b0;
      mul_start     <= 1'b0;
      mul_operand   <= '0;
      mul_gain      <= '0;
      mul_shift     <= 5'd8;
      timing_q      <= 1'b0;
      carrier_q     <= 1'b0;
      full_q        <= 1'b0;
      slope_ok      <= 1'b0;
      error_abs     <= '0;
      pending       <= '0;
      work          <= '0;
      r_limit       <= '0;
      r_seen        <= '0;
      r_from        <= '0;
      r_move        <= '0;
      r_step        <= '0;
      r_goal        <= '0;
      r_error       <= '0;
      guard_far     <= 1'b0;
      prof_seen     <= 1'b0;
      predicted     <= '0;
      jump          <= 1'b0;
      first         <= 1'b1;
      no_start      <= 1'b0;
      slope         <= '0;
      deviation     <= '0;
      sum_next      <= '0;
      moved_sel     <= '0;
      f4            <= '0;
      nco_sum       <= '0;
      u_value       <= '0;
      drift_mix     <= '0;
      cmd_ok        <= 1'b0;
      shift         <= '0;
      step          <= '0;
      r_next        <= '0;
      rate_ok       <= 1'b0;
      rate_next     <= '0;
      nco_ok        <= 1'b0;
      nco_next      <= '0;
      prev_ok       <= 1'b0;
      prev_symbol   <= '0;
      prev_error    <= '0;
      write_ptr     <= '0;
      count         <= '0;
      sum           <= '0;
      average       <= '0;
      f4_prev       <= '0;
      carrier_first <= 1'b1;
      carrier_wait  <= 1'b0;
      carrier_from  <= '0;
      for (int k = 0; k < MA_LEN; k++) begin
        history[k] <= '0;
      end
    end else begin
      done      <= 1'b0;
      mul_start <= 1'b0;

      case (step_q)
        ST_IDLE: begin
          if (start) begin
            timing_q <= timing_en;
            carrier_q <= carrier_go;
            full_q <= carrier_first && carrier_fit;
            if (carrier_go) begin
              carrier_first <= 1'b0;
            end
            if (!carrier_early) begin
              carrier_wait <= 1'b0;
            end
            no_start <= landing;
            slope_ok <= timing_en && prev_ok && (symbol == prev_symbol + SYM_W'(1));
            cmd_ok <= 1'b0;
            jump <= 1'b0;
            rate_ok <= 1'b0;
            nco_ok <= 1'b0;
            // A boundary passing during the calculation can land the r of an
            // earlier late record. Guard centering builds on that newest r so
            // that it is not undone, and the error keeps the r it was measured
            // with.
            r_next <= r_newest;
            r_seen <= E_W'(r_now);
            r_from <= E_W'(r_newest);
            moved_sel <= (model_delay == 2'd1) ? E_W'(moved_0) :
                         (model_delay == 2'd2) ? E_W'(moved_1) : E_W'(moved_2);
            r_limit <= E_W'(guard_len(mode, guard)) <<< 11;
            drift_mix <= (DRIFT_W'(rate_now) <<< (2 + int'(guard))) + DRIFT_W'(rate_now);
            step_q <= timing_en ? ST_PREP : carrier_go ? ST_C_ISSUE : ST_DONE;
          end
        end

        // Guard centering
        ST_PREP: begin
          error_abs <= E_W'(terr) - r_seen;
          pending   <= ((model_delay >= 2'd2) ? E_W'(applied_0) : '0) +
                       ((model_delay == 2'd3) ? E_W'(applied_1) : '0);
          work <= E_W'(prof_first) + E_W'(prof_last);
          step_q <= slope_ok ? ST_O_DIFF : (prof_ok && !hold) ? ST_TARGET : ST_EP_SUM;
        end

        ST_TARGET: begin
          work   <= -(work <<< 11);
          step_q <= ST_R_ISSUE;
        end

        ST_R_ISSUE: begin
          if (work > r_limit) begin
            r_goal <= r_limit;
          end else if (work < -r_limit) begin
            r_goal <= -r_limit;
          end else begin
            r_goal <= work;
          end
          mul_operand <= MUL_W'(work - r_from);
          mul_gain    <= gains.r_k;
          mul_shift   <= 5'(GAIN_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_R_STEP;
          step_q      <= ST_WAIT;
        end

        // r moves by at most N/64 per symbol, because the next error reads the
        // move before the window follows it and must stay inside its range
        ST_R_STEP: begin
          if (product > MUL_W'(r_step_max)) begin
            r_step <= r_step_max;
          end else if (product < -MUL_W'(r_step_max)) begin
            r_step <= -r_step_max;
          end else begin
            r_step <= E_W'(product);
          end
          r_error <= r_goal - r_from;
          step_q  <= ST_R_SUM;
        end

        ST_R_SUM: begin
          work   <= r_from + r_step;
          step_q <= ST_R_CLAMP;
        end

        // A guard centre further than the timing threshold holds off LOCKED
        ST_R_CLAMP: begin
          guard_far <= (r_error > r_settled) || (r_error < -r_settled);
          prof_seen <= 1'b1;
          if (work > r_limit) begin
            r_next <= TERR_W'(r_limit);
          end else if (work < -r_limit) begin
            r_next <= TERR_W'(-r_limit);
          end else begin
            r_next <= TERR_W'(work);
          end
          step_q <= ST_EP_SUM;
        end

        // Proportional term on the predicted error, set-point move fed forward
        ST_EP_SUM: begin
          work   <= E_W'(terr);
          r_move <= E_W'(r_next) - r_seen;
          step_q <= ST_EP_PEND;
        end

        ST_EP_PEND: begin
          work   <= work + pending;
          step_q <= ST_EP_DRIFT;
        end

        ST_EP_DRIFT: begin
          work   <= work + drift_pending;
          step_q <= ST_EP_SAT;
        end

        ST_EP_SAT: begin
          if (MUL_W'(work) > TERR_MAX) begin
            work <= E_W'(TERR_MAX);
          end else if (MUL_W'(work) < TERR_MIN) begin
            work <= E_W'(TERR_MIN);
          end
          step_q <= ST_U_ISSUE;
        end

        ST_U_ISSUE: begin
          predicted   <= TERR_W'(work);
          mul_operand <= -MUL_W'(work);
          mul_gain    <= first ? UNITY : gains.t_kp;
          first       <= 1'b0;
          mul_shift   <= 5'(GAIN_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_U_FEED;
          step_q      <= ST_WAIT;
        end

        ST_U_FEED: begin
          u_value <= product - MUL_W'(r_move);
          step_q  <= ST_U_CLAMP;
        end

        ST_U_CLAMP: begin
          if (u_value > U_MAX) begin
            u_value <= U_MAX;
          end else if (u_value < U_MIN) begin
            u_value <= U_MIN;
          end
          step_q <= ST_U_SHIFT;
        end

        ST_U_SHIFT: begin
          shift  <= SHIFT_W'((u_value + MUL_W'(2048)) >>> FRAC_BITS);
          step_q <= ST_U_STEP;
        end

        ST_U_STEP: begin
          step <= STEP_W'(u_value - (MUL_W'(shift) <<< FRAC_BITS));
          cmd_ok <= 1'b1;
          step_q <= slope_ok ? ST_O_REJECT : (count != '0) ? ST_RS_ISSUE :
                    carrier_q ? ST_C_ISSUE : ST_DONE;
        end

        // Open-loop slope into the moving average
        ST_O_DIFF: begin
          slope  <= O_W'(error_abs) - O_W'(prev_error);
          step_q <= ST_O_MOVED;
        end

        ST_O_MOVED: begin
          slope  <= slope - O_W'(moved_sel);
          step_q <= ST_O_DEV;
        end

        ST_O_DEV: begin
          deviation <= slope - O_W'(average);
          step_q    <= ST_O_JUMP;
        end

        // A jump of the error freezes guard centering before r is computed
        ST_O_JUMP: begin
          jump   <= jump_now;
          step_q <= (prof_ok && !hold && !jump_now) ? ST_TARGET : ST_EP_SUM;
        end

        ST_O_REJECT: begin
          if (deviation > O_W'(OUTLIER) || deviation < -O_W'(OUTLIER)) begin
            slope <= O_W'(average);
          end
          step_q <= ST_O_LIMIT;
        end

        ST_O_LIMIT: begin
          if (slope > O_W'(SLOPE_MAX)) begin
            slope <= O_W'(SLOPE_MAX);
          end else if (slope < -O_W'(SLOPE_MAX)) begin
            slope <= -O_W'(SLOPE_MAX);
          end
          step_q <= ST_O_ADD;
        end

        ST_O_ADD: begin
          sum_next <= sum + SUM_W'(slope);
          step_q   <= ST_O_PUSH;
        end

        ST_O_PUSH: begin
          sum                <= sum_next - SUM_W'(history[write_ptr]);
          history[write_ptr] <= HIST_W'(slope);
          write_ptr          <= write_ptr + 1'b1;
          if (count != 5'(MA_LEN)) begin
            count <= count + 1'b1;
          end
          step_q <= ST_MA_ISSUE;
        end

        ST_MA_ISSUE: begin
          mul_operand <= MUL_W'(sum);
          mul_gain    <= count_recip(count);
          mul_shift   <= 5'(RECIP_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_MA;
          step_q      <= ST_WAIT;
        end

        ST_MA: begin
          average <= HIST_W'(product);
          step_q  <= ST_RS_ISSUE;
        end

        // Farrow rate toward the negated slope
        ST_RS_ISSUE: begin
          mul_operand <= MUL_W'(average) <<< (9 - int'(mode));
          mul_gain    <= period_recip(guard);
          mul_shift   <= 5'(RECIP_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_RS_NEG;
          step_q      <= ST_WAIT;
        end

        ST_RS_NEG: begin
          u_value <= -product;
          step_q  <= ST_RS_SAT;
        end

        ST_RS_SAT: begin
          if (u_value > RATE_MAX) begin
            u_value <= RATE_MAX;
          end else if (u_value < RATE_MIN) begin
            u_value <= RATE_MIN;
          end
          step_q <= ST_RATE_ISSUE;
        end

        ST_RATE_ISSUE: begin
          mul_operand <= u_value - MUL_W'(rate_now);
          mul_gain    <= gains.t_kd;
          mul_shift   <= 5'(GAIN_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_RATE_SUM;
          step_q      <= ST_WAIT;
        end

        ST_RATE_SUM: begin
          u_value <= MUL_W'(rate_now) + product;
          step_q  <= ST_RATE_SAT;
        end

        ST_RATE_SAT: begin
          if (u_value > RATE_MAX) begin
            rate_next <= RATE_W'(RATE_MAX);
          end else if (u_value < RATE_MIN) begin
            rate_next <= RATE_W'(RATE_MIN);
          end else begin
            rate_next <= RATE_W'(u_value);
          end
          rate_ok <= 1'b1;
          step_q  <= carrier_q ? ST_C_ISSUE : ST_DONE;
        end

        // Carrier PI in velocity form
        ST_C_ISSUE: begin
          mul_operand <= MUL_W'(cerr);
          mul_gain    <= period_recip(guard);
          mul_shift   <= 5'(11 + int'(mode));
          mul_start   <= 1'b1;
          return_q    <= ST_C_KI;
          step_q      <= ST_WAIT;
        end

        ST_C_KI: begin
          f4          <= F4_W'(product);
          mul_operand <= product;
          mul_gain    <= full_q ? UNITY : gains.c_ki;
          mul_shift   <= 5'(CARRIER_FRAC);
          mul_start   <= 1'b1;
          return_q    <= full_q ? ST_C_FULL : ST_C_KP;
          step_q      <= ST_WAIT;
        end

        ST_C_KP: begin
          nco_sum     <= nco_now + product;
          mul_operand <= MUL_W'(f4) - MUL_W'(f4_prev);
          mul_gain    <= gains.c_kp;
          mul_shift   <= 5'(CARRIER_FRAC);
          mul_start   <= 1'b1;
          return_q    <= ST_C_SUM;
          step_q      <= ST_WAIT;
        end

        ST_C_SUM: begin
          nco_next <= nco_sum + product;
          nco_ok   <= 1'b1;
          f4_prev  <= f4;
          step_q   <= ST_DONE;
        end

        // First carrier update after TRACK entry, the whole offset at once.
        // The errors of the next two symbols see a window taken before it
        // landed and are left out of the PI.
        ST_C_FULL: begin
          nco_next     <= nco_now + product;
          nco_ok       <= 1'b1;
          carrier_wait <= 1'b1;
          carrier_from <= symbol + SYM_W'(3);
          step_q       <= ST_DONE;
        end

        // The error of the window after the landing starts no slope. In
        // variant D its branch weights compare with the landing window, and a
        // wrong first error would stay in the average for 16 symbols.
        ST_DONE: begin
          prev_ok     <= timing_q && !no_start;
          prev_symbol <= symbol;
          prev_error  <= error_abs;
          done        <= 1'b1;
          step_q      <= ST_IDLE;
        end

        ST_WAIT: begin
          if (mul_done) begin
            step_q <= return_q;
          end
        end

        default: begin
          step_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Drift left to the steps over the model delay
  // ---------------------------------------------------------------------------
  // Open-loop slope plus the rate's own movement per symbol, (N + Ng) rate
  // 2^-20 rounded half up, times the delay. Each stage is ready before
  // ST_EP_DRIFT, the earliest reader, three cycles after the start.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      drift_rate    <= '0;
      residual      <= '0;
      drift_pending <= '0;
    end else begin
      drift_rate <= E_W'((drift_mix + (DRIFT_W'(1) <<< (10 + int'(guard) - int'(mode))))
                         >>> (11 + int'(guard) - int'(mode)));
      residual <= E_W'(average) + drift_rate;
      case (model_delay)
        2'd1:    drift_pending <= residual;
        2'd2:    drift_pending <= residual <<< 1;
        default: drift_pending <= (residual <<< 1) + residual;
      endcase
    end
  end

  assign busy = (step_q != ST_IDLE);
  assign carrier_early = carrier_wait && ($signed(symbol - carrier_from) < 0);
  assign carrier_go = carrier_en && !carrier_early;
  assign jump_now = (deviation > O_W'(JUMP)) || (deviation < -O_W'(JUMP));

endmodule
