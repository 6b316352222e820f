// =============================================================================
// jcs_pilot_drift.sv : window drift not carried by A(n)
// =============================================================================
module jcs_pilot_drift
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  sym_t                     sym,
    input  logic                     record,
    input  logic signed [TERR_W-1:0] terr,
    input  logic                     terr_ok,
    output logic        [ ACC_W-1:0] drift
);

  localparam int U_W = TERR_W + 2;
  localparam int U_LIMIT = 2048;  // half a sample, in 1/4096 sample
  localparam int EST_W = 13;

  // ---------------------------------------------------------------------------
  // Previous record
  // ---------------------------------------------------------------------------
  logic                     prev_ok;
  logic signed [TERR_W-1:0] prev_terr;
  logic        [ ACC_W-1:0] prev_moved;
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
      prev_ok <= 1'b0;
    end else if (record) begin
      prev_ok <= terr_ok && tracking;
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      prev_terr   <= terr;
      prev_moved  <= sym.moved;
      prev_symbol <= sym.desc.symbol;
      prev_mode   <= sym.desc.mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Movement of the error not explained by A(n) + r
  // ---------------------------------------------------------------------------
  logic        [      1:0] take;
  logic        [      2:0] advance;
  logic        [      1:0] clear;
  logic signed [  U_W-1:0] terr_change;
  logic signed [  U_W-1:0] moved_change;
  logic signed [  U_W-1:0] unexplained;
  logic                    in_range;
  logic signed [EST_W-1:0] estimate;

  // Every tracked record advances the sum, and a record that follows the
  // previous one also updates the estimate first. A record outside tracking,
  // after a restart or in another mode starts the estimate again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take    <= '0;
      advance <= '0;
      clear   <= '0;
    end else begin
      take    <= {take[0], record && follows};
      advance <= {advance[1:0], record && tracking};
      clear   <= {clear[0], record && fresh};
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
  // Drift estimate and its sum
  // ---------------------------------------------------------------------------
  // The last change is the estimate, because the remainder that the steps
  // carry shrinks quickly while the Farrow rate settles. A change beyond half
  // a sample is a jump of the channel or a wrapped reading, not drift, and is
  // left out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate <= '0;
      drift    <= '0;
    end else begin
      if (clear[1]) begin
        estimate <= '0;
      end else if (take[1] && in_range) begin
        estimate <= EST_W'(unexplained);
      end
      if (advance[2]) begin
        drift <= drift + ACC_W'(estimate);
      end
    end
  end

endmodule
