// =============================================================================
// jcs_pilot_drift.sv : window drift and look reference
// =============================================================================
module jcs_pilot_drift
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  sym_t                           sym,
    input  logic                           start,
    input  logic                           record,
    input  logic signed [      TERR_W-1:0] terr,
    input  logic                           terr_ok,
    input  logic        [MAX_BRANCHES-1:0] coherent,
    input  logic                           deep,
    output logic        [       ACC_W-1:0] drift,
    output logic signed [      TERR_W-1:0] look
);

  localparam int U_W = TERR_W + 2;
  localparam int U_LIMIT = 2048;  // half a sample, in 1/4096 sample
  localparam int EST_W = 13;
  localparam int HIST = 4;
  localparam int HSUM_W = EST_W + 2;
  localparam int LOOK_W = TERR_W + 2;
  localparam logic signed [LOOK_W-1:0] LOOK_MAX = LOOK_W'((1 << (TERR_W - 1)) - 1);

  // ---------------------------------------------------------------------------
  // Previous record
  // ---------------------------------------------------------------------------
  logic                     prev_ok;
  logic                     prev_look_ok;
  logic signed [TERR_W-1:0] prev_terr;
  logic        [ ACC_W-1:0] prev_moved;
  logic        [ ACC_W-1:0] prev_acc;
  logic        [ SYM_W-1:0] prev_symbol;
  mode_e                    prev_mode;
  logic                     follows;
  logic                     tracking;
  logic                     fresh;

  assign tracking = (sym.state == ST_TRACK) || (sym.state == ST_LOCKED);
  assign fresh    = !tracking || sym.desc.disc.restart || (prev_ok && (sym.desc.mode != prev_mode));
  assign follows  = prev_ok && terr_ok && !fresh && (sym.desc.symbol == prev_symbol + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_ok      <= 1'b0;
      prev_look_ok <= 1'b0;
    end else if (record) begin
      prev_ok      <= terr_ok && tracking;
      prev_look_ok <= terr_ok && tracking && (coherent != '0) && deep;
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      prev_terr   <= terr;
      prev_moved  <= sym.moved;
      prev_acc    <= sym.rot_acc;
      prev_symbol <= sym.desc.symbol;
      prev_mode   <= sym.desc.mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Look reference of the next symbol
  // ---------------------------------------------------------------------------
  // sym carries the new symbol from the second cycle after its start and
  // rot_acc one cycle later. The record of the previous symbol is complete
  // before the start, which the pilot checker asserts.
  logic        [       3:0] look_step;
  logic                     look_follows;
  logic signed [ ACC_W-1:0] acc_change;

  // A(n) counts modulo N samples, so a change of the accumulated offset is
  // taken within +-N/2
  function automatic logic signed [ACC_W-1:0] wrap_period(logic [ACC_W-1:0] value, mode_e mode);
    logic [ACC_W-1:0] result;
    case (mode)
      MODE_1: result = ACC_W'($signed(value[22:0]));
      MODE_2: result = ACC_W'($signed(value[23:0]));
      default: result = value;
    endcase
    return $signed(result);
  endfunction
  logic signed [LOOK_W-1:0] look_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_step <= '0;
    end else begin
      look_step <= {look_step[2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (look_step[1]) begin
      acc_change <= wrap_period(sym.rot_acc - prev_acc, sym.desc.mode);
      look_follows <= prev_look_ok && (sym.desc.mode == prev_mode) &&
                      (sym.desc.symbol == prev_symbol + 1'b1) && !sym.desc.disc.restart;
    end
    if (look_step[2]) begin
      look_sum <= LOOK_W'(prev_terr) + LOOK_W'(acc_change);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look <= '0;
    end else if (look_step[3]) begin
      if (!look_follows) begin
        look <= '0;
      end else if (look_sum > LOOK_MAX) begin
        look <= TERR_W'(LOOK_MAX);
      end else if (look_sum < -LOOK_MAX) begin
        look <= -TERR_W'(LOOK_MAX);
      end else begin
        look <= TERR_W'(look_sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Movement of the error not explained by A(n) + r
  // ---------------------------------------------------------------------------
  logic        [      1:0] take;
  logic        [      3:0] advance;
  logic        [      2:0] clear;
  logic        [      2:0] keep;
  logic        [      2:0] deep_pipe;
  logic signed [  U_W-1:0] terr_change;
  logic signed [  U_W-1:0] moved_change;
  logic signed [  U_W-1:0] unexplained;
  logic                    in_range;
  logic                    accepted;
  logic signed [EST_W-1:0] newest;

  // Every tracked record advances the sum, and a record that follows the
  // previous one also updates the estimate first. A record outside tracking,
  // after a restart or in another mode starts the estimate again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take      <= '0;
      advance   <= '0;
      clear     <= '0;
      keep      <= '0;
      deep_pipe <= '0;
    end else begin
      take      <= {take[0], record && follows};
      advance   <= {advance[2:0], record && tracking};
      clear     <= {clear[1:0], record && fresh};
      keep      <= {keep[1:0], record && !fresh};
      deep_pipe <= {deep_pipe[1:0], record && deep};
    end
  end

  // The change of A(n) + r wraps with the accumulator, so it is taken as a
  // signed ACC_W difference
  always_ff @(posedge clk) begin
    terr_change  <= U_W'(terr) - U_W'(prev_terr);
    moved_change <= U_W'($signed(sym.moved - prev_moved));
    unexplained  <= terr_change - moved_change;
  end

  assign in_range = (unexplained <= U_W'(U_LIMIT)) && (unexplained >= -U_W'(U_LIMIT));

  // ---------------------------------------------------------------------------
  // Last four accepted changes
  // ---------------------------------------------------------------------------
  logic signed [ EST_W-1:0] history       [HIST];
  logic        [       2:0] history_count;
  logic signed [HSUM_W-1:0] history_sum;
  logic                     history_full;

  assign history_full = (history_count == 3'(HIST));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted      <= 1'b0;
      history_count <= '0;
      history_sum   <= '0;
      for (int k = 0; k < HIST; k++) begin
        history[k] <= '0;
      end
    end else begin
      accepted <= take[1] && in_range;
      if (clear[1]) begin
        history_count <= '0;
        history_sum   <= '0;
        for (int k = 0; k < HIST; k++) begin
          history[k] <= '0;
        end
      end else if (take[1] && in_range) begin
        history[0] <= EST_W'(unexplained);
        for (int k = 1; k < HIST; k++) begin
          history[k] <= history[k-1];
        end
        history_sum <= history_sum + HSUM_W'(EST_W'(unexplained)) - HSUM_W'(history[HIST-1]);
        if (!history_full) begin
          history_count <= history_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    newest <= EST_W'(unexplained);
  end

  // ---------------------------------------------------------------------------
  // Drift estimate and its sum
  // ---------------------------------------------------------------------------
  // The last change is the estimate, because the remainder that the steps
  // carry shrinks quickly while the Farrow rate settles. At a deep fade of a
  // branch the single reading can be wound by a turn, so the estimate takes
  // the mean of the last four changes there. A change beyond half a sample is
  // a jump of the channel or a wrapped reading, not drift, and is left out.
  logic signed [ EST_W-1:0] estimate;
  logic signed [HSUM_W-1:0] history_round;

  assign history_round = history_sum + HSUM_W'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate <= '0;
      drift    <= '0;
    end else begin
      if (clear[2]) begin
        estimate <= '0;
      end else if (keep[2] && deep_pipe[2] && history_full) begin
        estimate <= EST_W'(history_round >>> 2);
      end else if (accepted) begin
        estimate <= newest;
      end
      if (advance[3]) begin
        drift <= drift + ACC_W'(estimate);
      end
    end
  end

endmodule
