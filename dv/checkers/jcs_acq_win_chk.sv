// =============================================================================
// jcs_acq_win_chk.sv : window length, order and spacing
// =============================================================================
module jcs_acq_win_chk
  import jcs_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      stop,
    input logic                      tick,
    input logic                      take,
    input logic                      begin_window,
    input logic                      boundary,
    input logic        [  BIN_W-1:0] take_index,
    input logic        [  BIN_W-1:0] last_index,
    input logic        [  BIN_W-1:0] guard_samples,
    input logic signed [SHIFT_W-1:0] applied_shift
);

  localparam int COUNT_W = BIN_W + 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush || stop);

  // ---------------------------------------------------------------------------
  // Open window, samples taken, ticks of the gap
  // ---------------------------------------------------------------------------
  logic                      open;
  logic                      closed;
  logic        [COUNT_W-1:0] taken;
  logic        [COUNT_W-1:0] gap_ticks;
  logic signed [COUNT_W-1:0] gap_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      open         <= 1'b0;
      closed       <= 1'b0;
      taken        <= '0;
      gap_ticks    <= '0;
      gap_expected <= '0;
    end else begin
      if (begin_window) begin
        open   <= 1'b1;
        closed <= 1'b0;
        taken  <= COUNT_W'(1);
      end else if (take) begin
        taken <= taken + 1'b1;
      end
      if (boundary) begin
        open         <= 1'b0;
        closed       <= 1'b1;
        gap_ticks    <= '0;
        gap_expected <= COUNT_W'(guard_samples) + COUNT_W'(applied_shift);
      end else if (tick && !take) begin
        gap_ticks <= gap_ticks + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assumption of the proof, checked here
  // ---------------------------------------------------------------------------
  a_tick_gap :
  assert property (tick |=> !tick [* 2])
  else $error("jcs_acq_win: Fs ticks closer than three cycles");

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_no_overlap :
  assert property (begin_window |-> !open)
  else $error("jcs_acq_win: window started inside the previous one");

  a_take_inside :
  assert property (take && !begin_window |-> open && take_index == BIN_W'(taken))
  else $error("jcs_acq_win: sample %0d taken outside its place", take_index);

  a_window_length :
  assert property (boundary |-> open && taken == COUNT_W'(last_index) + 1'b1)
  else $error("jcs_acq_win: window of %0d samples", taken);

  a_gap_not_negative :
  assert property (boundary |-> applied_shift >= -$signed({1'b0, guard_samples}))
  else $error("jcs_acq_win: shift %0d beyond the guard", applied_shift);

  a_gap_length :
  assert property (begin_window && closed |-> gap_ticks == gap_expected)
  else $error("jcs_acq_win: gap of %0d ticks, %0d expected", gap_ticks, gap_expected);

endmodule

bind jcs_acq_win jcs_acq_win_chk u_win_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush || drop),
    .stop         (stop),
    .tick         (tick),
    .take         (take),
    .begin_window (begin_window),
    .boundary     (boundary),
    .take_index   (take_index),
    .last_index   (last_index),
    .guard_samples(guard_samples),
    .applied_shift(applied_shift)
);
