// =============================================================================
// jcs_acq_win_formal.sv : window generator spacing proof
// =============================================================================
module jcs_acq_win_formal
  import jcs_pkg::*;
#(
    parameter int TIME_W = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     stop,
    input logic                     drop,
    input logic                     start,
    input logic [       TIME_W-1:0] start_time,
    input mode_e                    start_mode,
    input guard_e                   start_guard,
    input logic                     tick,
    input logic [       TIME_W-1:0] tick_time,
    input logic signed [ SMP_W-1:0] tick_i,
    input logic signed [ SMP_W-1:0] tick_q,
    input logic                     lost,
    input logic                     cmd_valid,
    input logic signed [SHIFT_W-1:0] cmd_shift,
    input logic signed [ STEP_W-1:0] cmd_step,
    input logic                     cmd_jump,
    input logic [          GEN_W-1:0] generation,
    input logic [         BANK_W-1:0] bank,
    input logic [                2:0] period
);

  // Reduced timeline width, one branch
  jcs_win_if  win ();
  jcs_sync_if sync ();
  logic signed [SMP_W-1:0] tick_i_array[1];
  logic signed [SMP_W-1:0] tick_q_array[1];
  logic [ACC_W-1:0] window_offset;
  logic cut;

  assign tick_i_array[0] = tick_i;
  assign tick_q_array[0] = tick_q;

  jcs_acq_win #(
      .BRANCHES(1),
      .TIME_W  (TIME_W)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .stop         (stop),
      .drop         (drop),
      .start        (start),
      .start_time   (start_time),
      .start_mode   (start_mode),
      .start_guard  (start_guard),
      .tick         (tick),
      .tick_time    (tick_time),
      .tick_i       (tick_i_array),
      .tick_q       (tick_q_array),
      .in_use       (1'b1),
      .lost         (lost),
      .cmd_valid    (cmd_valid),
      .cmd_shift    (cmd_shift),
      .cmd_step     (cmd_step),
      .cmd_jump     (cmd_jump),
      .generation   (generation),
      .bank         (bank),
      .period       (period),
      .win          (win),
      .sync         (sync),
      .window_offset(window_offset),
      .cut          (cut)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle and legal modes
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (start_mode != 2'd3);
  end

endmodule

// -----------------------------------------------------------------------------
// Properties on the generator's own timeline
// -----------------------------------------------------------------------------
module jcs_acq_win_props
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
    input logic [         BIN_W-1:0] take_index,
    input logic [         BIN_W-1:0] last_index,
    input logic [         BIN_W-1:0] guard_samples,
    input logic signed [SHIFT_W-1:0] applied_shift,
    input logic                      sync_boundary,
    input logic [                 2:0] state,
    input logic [         BIN_W-1:0] index,
    input logic [     SHIFT_W:0] gap_left,
    input logic                      pend,
    input logic signed [SHIFT_W-1:0] pend_shift
);

  // Farrow strobes come at least 24 cycles apart. The proof assumes only
  // three, which covers the generator's two-cycle end of window.
  localparam int TICK_GAP = 3;

  logic [1:0] since_tick = '0;

  always_ff @(posedge clk) begin
    if (tick) begin
      since_tick <= 2'd1;
    end else if (since_tick != '0 && since_tick < 2'(TICK_GAP)) begin
      since_tick <= since_tick + 1'b1;
    end
  end

  always_comb begin
    if (tick && since_tick != '0) begin
      assume (since_tick >= 2'(TICK_GAP));
    end
  end

  localparam logic [2:0] WG_WAIT = 3'd1;
  localparam logic [2:0] WG_COLLECT = 3'd2;
  localparam logic [2:0] WG_END = 3'd3;
  localparam logic [2:0] WG_GAP = 3'd4;

  localparam int COUNT_W = BIN_W + 2;

  // Window open from its first sample to its boundary, samples taken, and
  // ticks counted from the boundary to the next window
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

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst_n && started) begin
      // A window never starts inside the previous one
      assert (!(begin_window && open));

      // A window takes exactly N consecutive samples, then ends at a boundary
      assert (!take || begin_window || open);
      assert (!open || taken <= COUNT_W'(last_index) + 1'b1);
      assert (!boundary || (open && taken == COUNT_W'(last_index) + 1'b1));
      assert (!take || take_index == (begin_window ? '0 : BIN_W'(taken)));

      // The gap after a boundary is the guard plus the applied shift, never
      // negative, and no tick is lost between the window and its gap
      assert (!boundary || applied_shift >= -$signed({1'b0, guard_samples}));
      assert (!closed || gap_expected >= 0);
      assert (!(begin_window && closed) || gap_ticks == gap_expected);

      // Inductive strengthening: harness counts against the generator's own
      assert (open == (state == WG_COLLECT || state == WG_END));
      assert (closed == (state == WG_GAP));
      assert (state != WG_COLLECT || (taken == COUNT_W'(index) && index <= last_index
                                      && index != '0));
      assert (state != WG_END || taken == COUNT_W'(last_index) + 1'b1);
      assert (state != WG_GAP || gap_ticks + COUNT_W'(gap_left) == gap_expected);
      assert (!pend || (state != 3'd0 && pend_shift >= -$signed({1'b0, guard_samples})));
      assert (state != WG_END || since_tick != '0);

      // The boundary pulse follows the generator's boundary by one cycle
      assert (!sync_boundary || !open);
    end
  end

endmodule

bind jcs_acq_win jcs_acq_win_props u_props (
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
    .applied_shift(applied_shift),
    .sync_boundary(sync.boundary),
    .state        (state),
    .index        (index),
    .gap_left     (gap_left),
    .pend         (pend),
    .pend_shift   (pend_shift)
);
