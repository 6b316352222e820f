// =============================================================================
// jcs_acq_win.sv : FFT window generator, boundaries and descriptors
// =============================================================================
module jcs_acq_win
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1,
    parameter int TIME_W   = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic stop,
    input logic drop,

    // Start from acquisition
    input logic                start,
    input logic   [TIME_W-1:0] start_time,
    input mode_e               start_mode,
    input guard_e              start_guard,

    // Corrected timeline
    input logic                       tick,
    input logic        [  TIME_W-1:0] tick_time,
    input logic signed [   SMP_W-1:0] tick_i   [BRANCHES],
    input logic signed [   SMP_W-1:0] tick_q   [BRANCHES],
    input logic        [BRANCHES-1:0] in_use,
    input logic        [BRANCHES-1:0] lost,

    // Loop commands and configuration
    input logic                      cmd_valid,
    input logic signed [SHIFT_W-1:0] cmd_shift,
    input logic signed [ STEP_W-1:0] cmd_step,
    input logic                      cmd_jump,
    input logic        [  GEN_W-1:0] generation,
    input logic        [ BANK_W-1:0] bank,
    input logic        [        2:0] period,

           jcs_win_if.src              win,
           jcs_sync_if.src             sync,
    output logic           [ACC_W-1:0] window_offset,
    output logic                       cut
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    WG_IDLE    = 3'd0,
    WG_WAIT    = 3'd1,
    WG_COLLECT = 3'd2,
    WG_END     = 3'd3,
    WG_GAP     = 3'd4
  } wg_state_e;

  localparam int GAP_W = SHIFT_W + 1;
  localparam int DELTA_W = ACC_W + 1;
  localparam int CYCLE_W = 4;
  localparam int CYCLE_LEN = 12;  // common multiple of the pattern periods 1 to 4
  localparam int JUMP_SHIFT = 8;

  // Window count modulo 12 reduced to the pattern period
  function automatic logic [1:0] pattern_of(logic [CYCLE_W-1:0] windows, logic [2:0] length);
    case (length)
      3'd2: return {1'b0, windows[0]};
      3'd3:
      return 2'(windows - ((windows >= 4'd9) ? 4'd9 : (windows >= 4'd6) ? 4'd6 :
                                    (windows >= 4'd3) ? 4'd3 : 4'd0));
      3'd4: return windows[1:0];
      default: return 2'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------
  wg_state_e                  state;
  logic        [  TIME_W-1:0] wait_time;
  mode_e                      mode;
  guard_e                     guard;
  logic        [   BIN_W-1:0] index;
  logic        [   GAP_W-1:0] gap_left;
  logic        [   SYM_W-1:0] count;
  logic                       first_window;
  logic        [   GEN_W-1:0] prev_generation;
  logic        [BRANCHES-1:0] prev_set;
  logic        [BRANCHES-1:0] win_set;
  logic        [BRANCHES-1:0] open_set;
  logic        [   ACC_W-1:0] acc;
  logic signed [ SHIFT_W-1:0] last_shift;
  logic                       last_jump;
  logic        [ CYCLE_W-1:0] cycle;
  desc_t                      desc;

  // Pending loop command, clipped when it arrives
  logic                       pend;
  logic signed [ SHIFT_W-1:0] pend_shift;
  logic signed [  STEP_W-1:0] pend_step;
  logic signed [ DELTA_W-1:0] pend_delta;
  logic                       pend_jump;

  // Samples of the current tick, one beat per branch
  logic        [BRANCHES-1:0] beat_pend;
  logic signed [   SMP_W-1:0] beat_i          [BRANCHES];
  logic signed [   SMP_W-1:0] beat_q          [BRANCHES];
  logic        [   BIN_W-1:0] beat_index;
  logic                       beat_first;
  logic                       beat_last;

  logic        [   BIN_W-1:0] guard_samples;
  logic        [   BIN_W-1:0] last_index;
  logic        [   ACC_W-1:0] acc_mask;
  logic                       take;
  logic                       begin_window;
  logic        [   BIN_W-1:0] take_index;
  logic                       boundary;
  logic        [BRANCHES-1:0] live_pend;
  logic        [BRANCHES-1:0] beat_pick;
  logic        [BRANCHES-1:0] abort_now;
  logic signed [ SHIFT_W-1:0] clip_shift;
  logic signed [ SHIFT_W-1:0] applied_shift;
  logic signed [  STEP_W-1:0] applied_step;
  logic signed [ DELTA_W-1:0] applied_delta;
  logic        [   ACC_W-1:0] acc_next;
  logic                       shift_jump;
  logic                       clear;
  logic                       window_open;
  logic                       boundary_out;
  logic                       last_boundary;
  logic                       cut_now;

  assign guard_samples = guard_len(mode, guard);
  assign last_index = BIN_W'(fft_size(mode) - 1'b1);
  assign acc_mask = ACC_W'((32'd1 << (FRAC_BITS + 11 + int'(mode))) - 1);

  assign begin_window = tick && (((state == WG_WAIT) && (tick_time == wait_time))
                                 || ((state == WG_GAP) && (gap_left == '0)));
  assign take = begin_window || (tick && (state == WG_COLLECT));
  assign take_index = begin_window ? '0 : index;
  assign boundary = (state == WG_END) && (beat_pend == '0);
  assign abort_now = lost & open_set;
  assign live_pend = beat_pend & ~abort_now;

  // A window ends with a boundary when a branch has completed it. At the end
  // of a run that boundary is still given, because jcs_fft reads that branch
  // out. A window that no branch completed is cut and counted instead.
  assign clear = flush || stop || drop;
  assign window_open = (state == WG_COLLECT) || (state == WG_END);
  assign boundary_out = boundary && (win_set != '0);
  assign last_boundary = drop && !flush && !stop && boundary_out;
  assign cut_now = (stop || drop) && !flush && window_open && !last_boundary
                 && ((win_set & ~open_set) == '0);

  assign applied_shift = pend ? pend_shift : '0;
  assign applied_step = pend ? pend_step : '0;
  assign applied_delta = pend ? pend_delta : '0;
  assign acc_next = ACC_W'(DELTA_W'(acc) + applied_delta) & acc_mask;
  assign shift_jump = (last_shift > SHIFT_W'(JUMP_SHIFT)) || (last_shift < -SHIFT_W'(JUMP_SHIFT));

  always_comb begin
    beat_pick = '0;
    for (int b = BRANCHES - 1; b >= 0; b--) begin
      if (live_pend[b]) begin
        beat_pick = '0;
        beat_pick[b] = 1'b1;
      end
    end
  end

  always_comb begin
    if ((SHIFT_W + 2)'(cmd_shift) < -signed'({1'b0, guard_samples})) begin
      clip_shift = -SHIFT_W'(guard_samples);
    end else begin
      clip_shift = cmd_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state           <= WG_IDLE;
      wait_time       <= '0;
      mode            <= MODE_1;
      guard           <= GUARD_1_4;
      index           <= '0;
      gap_left        <= '0;
      count           <= '0;
      first_window    <= 1'b1;
      prev_generation <= '0;
      prev_set        <= '0;
      win_set         <= '0;
      open_set        <= '0;
      acc             <= '0;
      last_shift      <= '0;
      last_jump       <= 1'b0;
      cycle           <= '0;
      beat_pend       <= '0;
      beat_index      <= '0;
      beat_first      <= 1'b0;
      beat_last       <= 1'b0;
    end else begin
      if (start && state == WG_IDLE) begin
        state        <= WG_WAIT;
        wait_time    <= start_time;
        mode         <= start_mode;
        guard        <= start_guard;
        count        <= '0;
        first_window <= 1'b1;
        acc          <= '0;
        last_shift   <= '0;
        last_jump    <= 1'b0;
        cycle        <= '0;
      end

      // Sample of a window
      if (take) begin
        beat_pend  <= (begin_window ? in_use : win_set) & ~abort_now;
        beat_index <= take_index;
        beat_first <= begin_window;
        beat_last  <= take_index == last_index;
        index      <= take_index + 1'b1;
        state      <= (take_index == last_index) ? WG_END : WG_COLLECT;
      end else begin
        beat_pend <= live_pend & ~beat_pick;
      end

      if (begin_window) begin
        count           <= count + 1'b1;
        cycle           <= (cycle == CYCLE_W'(CYCLE_LEN - 1)) ? '0 : cycle + 1'b1;
        first_window    <= 1'b0;
        prev_generation <= generation;
        prev_set        <= in_use;
        win_set         <= in_use & ~abort_now;
        open_set        <= in_use & ~abort_now;
      end else if (beat_last) begin
        open_set <= open_set & ~beat_pick & ~abort_now;
      end else begin
        open_set <= open_set & ~abort_now;
      end

      // Gap countdown
      if (tick && state == WG_GAP && gap_left != '0) begin
        gap_left <= gap_left - 1'b1;
      end

      // Boundary: apply the pending shift and step
      if (boundary) begin
        state      <= WG_GAP;
        gap_left   <= GAP_W'(guard_samples) + GAP_W'(applied_shift);
        last_shift <= applied_shift;
        last_jump  <= pend && pend_jump;
        acc        <= acc_next;
      end

      // Branch lost inside a window
      if (!begin_window && abort_now != '0) begin
        win_set <= win_set & ~abort_now;
      end
    end
  end

  // Loop command, the latest before a boundary applies there. jcs_loop holds
  // cmd_valid up to sync.boundary, so a command seen in the boundary cycle or
  // the one after it is the one just applied and must not be taken again.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pend       <= 1'b0;
      pend_shift <= '0;
      pend_step  <= '0;
      pend_delta <= '0;
      pend_jump  <= 1'b0;
    end else if (boundary) begin
      pend <= 1'b0;
    end else if (cmd_valid && state != WG_IDLE && !sync.boundary) begin
      pend       <= 1'b1;
      pend_shift <= clip_shift;
      pend_step  <= cmd_step;
      pend_delta <= (DELTA_W'(clip_shift) <<< FRAC_BITS) + DELTA_W'(cmd_step);
      pend_jump  <= cmd_jump;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc <= '0;
    end else if (begin_window) begin
      desc.symbol          <= count;
      desc.mode            <= mode;
      desc.guard           <= guard;
      desc.shift           <= last_shift;
      desc.acc             <= acc;
      desc.generation      <= generation;
      desc.bank            <= bank;
      desc.branches        <= MAX_BRANCHES'(in_use);
      desc.pattern         <= pattern_of(cycle, period);
      desc.disc.lock       <= 1'b0;
      desc.disc.drop       <= 1'b0;
      desc.disc.restart    <= first_window;
      desc.disc.commit     <= !first_window && (generation != prev_generation);
      desc.disc.branch_set <= !first_window && (in_use != prev_set);
      desc.disc.timing     <= shift_jump || last_jump;
    end else if (abort_now != '0) begin
      desc.branches        <= desc.branches & ~MAX_BRANCHES'(abort_now);
      desc.disc.branch_set <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (take) begin
      for (int b = 0; b < BRANCHES; b++) begin
        beat_i[b] <= tick_i[b];
        beat_q[b] <= tick_q[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window port
  // ---------------------------------------------------------------------------
  logic                       out_valid;
  logic        [BRANCH_W-1:0] out_branch;
  logic        [   BIN_W-1:0] out_index;
  logic                       out_first;
  logic                       out_last;
  logic signed [   SMP_W-1:0] out_i;
  logic signed [   SMP_W-1:0] out_q;
  logic        [BRANCHES-1:0] out_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_abort <= '0;
    end else begin
      out_valid <= !clear && !take && live_pend != '0;
      out_abort <= clear ? open_set : abort_now;
    end
  end

  always_ff @(posedge clk) begin
    out_branch <= '0;
    out_i      <= beat_i[0];
    out_q      <= beat_q[0];
    for (int b = 0; b < BRANCHES; b++) begin
      if (beat_pick[b]) begin
        out_branch <= BRANCH_W'(b);
        out_i      <= beat_i[b];
        out_q      <= beat_q[b];
      end
    end
    out_index <= beat_index;
    out_first <= beat_first;
    out_last  <= beat_last;
  end

  assign win.valid  = out_valid;
  assign win.branch = out_branch;
  assign win.index  = out_index;
  assign win.first  = out_first;
  assign win.last   = out_last;
  assign win.i      = out_i;
  assign win.q      = out_q;
  assign win.desc   = desc;
  assign win.abort  = MAX_BRANCHES'(out_abort);

  // ---------------------------------------------------------------------------
  // Boundary and timeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      sync.boundary      <= 1'b0;
      sync.symbol        <= '0;
      sync.shift_applied <= '0;
      sync.step_applied  <= '0;
      sync.acc           <= '0;
    end else begin
      sync.boundary <= boundary_out;
      if (boundary_out) begin
        sync.symbol        <= desc.symbol;
        sync.shift_applied <= applied_shift;
        sync.step_applied  <= applied_step;
        sync.acc           <= acc_next;
      end
    end
  end

  // A stop or flush inside a window keeps both flags up for the cycle of its
  // win.abort, as a boundary does, so the window never ends without one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync.running    <= 1'b0;
      sync.collecting <= 1'b0;
    end else if (clear) begin
      sync.running    <= (open_set != '0) || last_boundary;
      sync.collecting <= (open_set != '0) || last_boundary;
    end else begin
      sync.running    <= state != WG_IDLE || start;
      sync.collecting <= state == WG_COLLECT || state == WG_END || begin_window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut <= 1'b0;
    end else begin
      cut <= cut_now;
    end
  end

  assign sync.mode     = mode;
  assign sync.guard    = guard;
  assign window_offset = acc;

endmodule
