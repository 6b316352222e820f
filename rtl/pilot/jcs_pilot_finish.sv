// =============================================================================
// jcs_pilot_finish.sv : per-symbol normalization and error record
// =============================================================================
module jcs_pilot_finish
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter int NUM_W = 50,
    parameter int SPQ_W = 38,
    parameter int SUM_W = 28,
    parameter int CNT_W = 10
) (
    input logic clk,
    input logic rst_n,
    input sym_t sym,

    input logic                           slope_done,
    input logic        [       NUM_W-1:0] num_mag,
    input logic                           num_neg,
    input logic        [      DIFF_W-1:0] diff_count,
    input logic        [       SPQ_W-1:0] spq,
    input logic        [MAX_BRANCHES-1:0] coherent,
    input logic        [MAX_BRANCHES-1:0] use_branch,
    input logic        [    BRANCH_W-1:0] best_branch,
    input logic        [      WEXP_W-1:0] other_shift,
    input logic signed [      TERR_W-1:0] look,

    input logic                    cp_done,
    input logic                    cp_ok,
    input logic signed [SUM_W-1:0] cp_sum  [MAX_BRANCHES],
    input logic        [CNT_W-1:0] cp_count[MAX_BRANCHES],

    input logic                       search_done,
    input logic signed [  IOFF_W-1:0] ioff,
    input logic                       ioff_sure,
    input logic        [         1:0] phase,
    input logic                       phase_sure,
    input logic        [ENERGY_W-1:0] energy_sp   [MAX_BRANCHES],
    input logic        [ COUNT_W-1:0] count_sp    [MAX_BRANCHES],
    input logic        [ENERGY_W-1:0] energy_other[MAX_BRANCHES],
    input logic        [ COUNT_W-1:0] count_other [MAX_BRANCHES],

    input  logic                      prof_new,
    input  logic signed [SHIFT_W-1:0] prof_first,
    input  logic signed [SHIFT_W-1:0] prof_last,
    output logic                      prof_taken,

    output logic                           err_valid,
    output logic        [       SYM_W-1:0] err_symbol,
    output logic signed [      TERR_W-1:0] err_terr,
    output logic                           err_terr_ok,
    output logic signed [       ANG_W-1:0] err_cerr,
    output logic                           err_cerr_ok,
    output logic        [    METRIC_W-1:0] err_energy,
    output logic signed [      IOFF_W-1:0] err_ioff,
    output logic                           err_ioff_ok,
    output logic        [             1:0] err_phase,
    output logic                           err_phase_ok,
    output logic                           err_prof_ok,
    output logic signed [     SHIFT_W-1:0] err_prof_first,
    output logic signed [     SHIFT_W-1:0] err_prof_last,
    output logic        [MAX_BRANCHES-1:0] err_coherent
);

  localparam int DW = 58;
  localparam int VW = 38;
  localparam int QW = 28;
  localparam int MEAN_W = POW_W;
  localparam int RATIO_SH = 12;  // Q4.12
  localparam int WIDE = 1 << WEXP_W;
  localparam int CPN_W = SUM_W + WIDE;
  localparam int CPD_W = CNT_W + WIDE;

  typedef enum logic [2:0] {
    FIN_IDLE,
    FIN_TERR,
    FIN_CERR,
    FIN_MEAN_SP,
    FIN_MEAN_OTHER,
    FIN_RATIO,
    FIN_EMIT
  } fin_e;

  fin_e              state;
  logic              got_slope;
  logic              got_cp;
  logic              got_search;
  logic              div_start;
  logic [    DW-1:0] div_dividend;
  logic [    VW-1:0] div_divisor;
  logic              div_done;
  logic [    QW-1:0] div_quotient;
  logic              div_overflow;
  logic [      QW:0] rounded;
  logic [MEAN_W-1:0] mean_sp;
  logic [MEAN_W-1:0] mean_other;

  assign rounded = ((QW + 1)'(div_quotient) + 1'b1) >> 1;

  // ---------------------------------------------------------------------------
  // Continual-pilot sums with the branch weights of the slope
  // ---------------------------------------------------------------------------
  // The best branch is scaled up by 2^other_shift instead of the other branch
  // down, so the counts stay exact.
  logic        [BRANCH_W-1:0] other_branch;
  logic                       use_other;
  logic signed [   CPN_W-1:0] cp_num;
  logic signed [   CPN_W-1:0] cp_best;
  logic signed [   CPN_W-1:0] cp_other;
  logic        [   CPD_W-1:0] cp_den;
  logic        [   CPN_W-1:0] cp_mag;
  logic                       cp_neg;

  assign other_branch = BRANCH_W'(!best_branch);
  assign use_other    = (use_branch == '1);

  assign cp_best  = use_branch[best_branch] ? CPN_W'(cp_sum[best_branch]) <<< other_shift : '0;
  assign cp_other = use_other ? CPN_W'(cp_sum[other_branch]) : '0;

  always_ff @(posedge clk) begin
    cp_num <= cp_best + cp_other;
    cp_den <= (use_branch[best_branch] ? (CPD_W'(cp_count[best_branch]) << other_shift) : '0) +
              (use_other ? CPD_W'(cp_count[other_branch]) : '0);
    cp_neg <= cp_num[CPN_W-1];
    cp_mag <= cp_num[CPN_W-1] ? CPN_W'(-cp_num) : CPN_W'(cp_num);
  end

  // ---------------------------------------------------------------------------
  // Pattern energies of the branches used
  // ---------------------------------------------------------------------------
  logic [ENERGY_W:0] used_energy_sp;
  logic [ENERGY_W:0] used_energy_other;
  logic [ COUNT_W:0] used_count_sp;
  logic [ COUNT_W:0] used_count_other;

  always_ff @(posedge clk) begin
    used_energy_sp    <= (use_branch[0] ? (ENERGY_W + 1)'(energy_sp[0]) : '0) +
                         (use_branch[1] ? (ENERGY_W + 1)'(energy_sp[1]) : '0);
    used_energy_other <= (use_branch[0] ? (ENERGY_W + 1)'(energy_other[0]) : '0) +
                         (use_branch[1] ? (ENERGY_W + 1)'(energy_other[1]) : '0);
    used_count_sp     <= (use_branch[0] ? (COUNT_W + 1)'(count_sp[0]) : '0) +
                         (use_branch[1] ? (COUNT_W + 1)'(count_sp[1]) : '0);
    used_count_other  <= (use_branch[0] ? (COUNT_W + 1)'(count_other[0]) : '0) +
                         (use_branch[1] ? (COUNT_W + 1)'(count_other[1]) : '0);
  end

  jcs_pilot_div #(
      .DW(DW),
      .VW(VW),
      .QW(QW)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .dividend(div_dividend),
      .divisor (div_divisor),
      .done    (div_done),
      .quotient(div_quotient),
      .overflow(div_overflow)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FIN_IDLE;
      got_slope  <= 1'b0;
      got_cp     <= 1'b0;
      got_search <= 1'b0;
      div_start  <= 1'b0;
      err_valid  <= 1'b0;
      prof_taken <= 1'b0;
    end else begin
      div_start  <= 1'b0;
      err_valid  <= 1'b0;
      prof_taken <= 1'b0;
      got_slope  <= got_slope || slope_done;
      got_cp     <= got_cp || cp_done;
      got_search <= got_search || search_done;
      case (state)
        FIN_IDLE: begin
          if (got_slope && got_cp && got_search) begin
            got_slope  <= 1'b0;
            got_cp     <= 1'b0;
            got_search <= 1'b0;
            div_start  <= 1'b1;
            state      <= FIN_TERR;
          end
        end
        FIN_TERR, FIN_CERR, FIN_MEAN_SP, FIN_MEAN_OTHER: begin
          if (div_done) begin
            div_start <= 1'b1;
            state     <= fin_e'(state + 1'b1);
          end
        end
        FIN_RATIO: begin
          if (div_done) begin
            state <= FIN_EMIT;
          end
        end
        default: begin
          err_valid  <= 1'b1;
          prof_taken <= err_prof_ok;
          state      <= FIN_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    case (state)
      FIN_IDLE: begin
        div_dividend <= DW'(num_mag) << (6 + int'(sym.desc.mode));
        div_divisor  <= VW'(spq);
      end
      FIN_TERR: begin
        div_dividend <= DW'(cp_mag) << 1;
        div_divisor  <= VW'(cp_den);
      end
      FIN_CERR: begin
        div_dividend <= DW'(used_energy_sp);
        div_divisor  <= VW'(used_count_sp);
      end
      FIN_MEAN_SP: begin
        div_dividend <= DW'(used_energy_other);
        div_divisor  <= VW'(used_count_other);
      end
      default: begin
        div_dividend <= DW'(mean_sp) << RATIO_SH;
        div_divisor  <= div_overflow ? '0 : VW'(div_quotient);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  localparam int FIT_W = QW + 3;
  localparam logic signed [FIT_W-1:0] TERR_MAX = FIT_W'((1 << (TERR_W - 1)) - 1);

  logic                    fit_valid;
  logic                    sum_valid;
  logic                    fit_ok;
  logic signed [FIT_W-1:0] fit;
  logic signed [FIT_W-1:0] fit_look;

  // Fit plus look reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fit_valid <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      fit_valid <= div_done && (state == FIN_TERR);
      sum_valid <= fit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (div_done && (state == FIN_TERR)) begin
      fit_ok <= sym.sp_phase_ok && (diff_count != '0) && !div_overflow;
      fit    <= num_neg ? -$signed(FIT_W'(rounded)) : $signed(FIT_W'(rounded));
    end
  end

  always_ff @(posedge clk) begin
    fit_look <= fit + FIT_W'(look);
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      err_terr_ok <= fit_ok;
      if (!fit_ok) begin
        err_terr <= '0;
      end else if (fit_look > TERR_MAX) begin
        err_terr <= TERR_W'(TERR_MAX);
      end else if (fit_look < -TERR_MAX) begin
        err_terr <= -TERR_W'(TERR_MAX);
      end else begin
        err_terr <= TERR_W'(fit_look);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (div_done) begin
      case (state)
        FIN_CERR: begin
          err_cerr_ok <= cp_ok && (cp_den != '0) && !div_overflow;
          if (!cp_ok || (cp_den == '0) || div_overflow) begin
            err_cerr <= '0;
          end else begin
            err_cerr <= cp_neg ? -ANG_W'(rounded) : ANG_W'(rounded);
          end
        end
        FIN_MEAN_SP: begin
          mean_sp <= div_overflow ? '0 : MEAN_W'(div_quotient);
        end
        FIN_MEAN_OTHER: begin
          mean_other <= div_overflow ? '0 : MEAN_W'(div_quotient);
        end
        FIN_RATIO: begin
          if ((mean_sp == '0) || (mean_other == '0)) begin
            err_energy <= '0;
          end else if (div_overflow || (div_quotient >= QW'(1 << METRIC_W))) begin
            err_energy <= '1;
          end else begin
            err_energy <= METRIC_W'(div_quotient);
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == FIN_RATIO && div_done) begin
      err_symbol <= sym.desc.symbol;
      err_ioff <= ioff;
      err_ioff_ok <= (sym.state == ST_FREQ) && ioff_sure;
      err_phase <= phase;
      err_phase_ok   <= ((sym.state == ST_PHASE) || ((sym.state == ST_FREQ) && ioff_sure)) &&
                        phase_sure;
      err_coherent <= coherent;
      err_prof_ok <= prof_new;
      err_prof_first <= prof_first;
      err_prof_last <= prof_last;
    end
  end

endmodule
