// =============================================================================
// jcs_eq_est.sv : pilot store and channel interpolation
// =============================================================================
module jcs_eq_est
  import jcs_pkg::*;
#(
    parameter  int BRANCHES      = 1,
    localparam int STORE_W       = 38,
    localparam int HEXP_W        = 6,
    localparam int HM_W          = 16,
    localparam int FRAC_W        = 16,
    localparam int PITCH_RECIP_W = 17,
    localparam int TURN_W        = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Beat in
    input  logic                       in_valid,
    input  logic                       in_sop,
    input  logic                       in_eop,
    input  logic                       in_carrier_last,
    input  logic        [BRANCH_W-1:0] in_branch,
    input  logic        [   CAR_W-1:0] in_index,
    input  logic signed [   FFT_W-1:0] in_i,
    input  logic signed [   FFT_W-1:0] in_q,
    input  logic        [   EXP_W-1:0] in_exponent,
    input  logic                       in_sp,
    input  logic                       in_sp_sign,
    output logic        [  GRID_W-1:0] in_grid,

    // Pass parameters
    input logic [     PSHIFT_W-1:0] pitch,
    input logic [PITCH_RECIP_W-1:0] pitch_recip,
    input logic [        CAR_W-1:0] last_carrier,

    // Store rotation, turns at grid carrier 0 and per grid step
    input logic [BRANCHES-1:0][TURN_W-1:0] turn_start,
    input logic [BRANCHES-1:0][TURN_W-1:0] turn_step,

    // Passband centre, turn of carrier k is centre_base + k * centre_rate
    input logic [TURN_W-1:0] centre_base,
    input logic [TURN_W-1:0] centre_rate,

    // Grid read port
    input  logic                grid_rd,
    input  logic [BRANCH_W-1:0] grid_branch,
    input  logic [  GRID_W-1:0] grid_addr,
    output logic                grid_ack,
    output logic [ STORE_W-1:0] grid_data,

    // Beat out
    output logic                       out_valid,
    output logic                       out_eop,
    output logic                       out_carrier_last,
    output logic        [BRANCH_W-1:0] out_branch,
    output logic        [   CAR_W-1:0] out_index,
    output logic signed [   FFT_W-1:0] out_y_i,
    output logic signed [   FFT_W-1:0] out_y_q,
    output logic        [   EXP_W-1:0] out_y_exponent,
    output logic signed [    HM_W-1:0] out_h_i,
    output logic signed [    HM_W-1:0] out_h_q,
    output logic        [  HEXP_W-1:0] out_h_exponent,

    // New pilot beside the stored entry it replaces, turned
    output logic                       pair_valid,
    output logic        [BRANCH_W-1:0] pair_branch,
    output logic signed [    HM_W-1:0] pair_new_i,
    output logic signed [    HM_W-1:0] pair_new_q,
    output logic        [  HEXP_W-1:0] pair_new_exponent,
    output logic signed [    HM_W-1:0] pair_old_i,
    output logic signed [    HM_W-1:0] pair_old_q,
    output logic        [  HEXP_W-1:0] pair_old_exponent,
    output logic                       busy
);

  localparam int TAPS = 12;
  localparam int TAP_W = 4;
  localparam int ROW_W = 4;
  localparam int RING = 16;
  localparam int RING_W = 4;
  localparam int LS_PITCH = 3;
  localparam int ROTATE_LATENCY = 13;
  localparam int FIFO_DEPTH = BRANCHES * (11 * LS_PITCH + 1) + 8 + 2 * ROTATE_LATENCY;
  localparam int COUNT_W = GRID_W + 1;
  localparam int ROTATE_TURN_W = 20;
  localparam int WRITE_BACK_DEPTH = 4;

  // Beat as carried from the push side to the interpolator
  typedef struct packed {
    logic                    eop;
    logic                    carrier_last;
    logic [BRANCH_W-1:0]     branch;
    logic [CAR_W-1:0]        index;
    logic signed [FFT_W-1:0] y_i;
    logic signed [FFT_W-1:0] y_q;
    logic [EXP_W-1:0]        y_exponent;
  } beat_t;

  typedef struct packed {
    beat_t               beat;
    logic [GRID_W-1:0]   grid;
    logic [TAP_W-1:0]    tap;
    logic [PSHIFT_W-1:0] phase;
  } entry_t;

  // Store entry, value = mantissa * 2^exponent
  typedef struct packed {
    logic [HEXP_W-1:0]      exponent;
    logic signed [HM_W-1:0] i;
    logic signed [HM_W-1:0] q;
  } grid_value_t;

  function automatic logic signed [HM_W-1:0] pilot_mantissa(logic signed [FFT_W-1:0] value,
                                                            logic negate);
    logic signed [FFT_W:0] signed_value;
    logic signed [FFT_W:0] scaled;
    signed_value = negate ? -(FFT_W + 1)'(value) : (FFT_W + 1)'(value);
    scaled       = signed_value >>> 2;
    if (scaled > (FFT_W + 1)'(2 ** (HM_W - 1) - 1)) begin
      return HM_W'(2 ** (HM_W - 1) - 1);
    end
    return HM_W'(scaled);
  endfunction

  // ---------------------------------------------------------------------------
  // Grid position of each beat
  // ---------------------------------------------------------------------------
  logic [PSHIFT_W-1:0] phase;
  logic [  GRID_W-1:0] grid;
  logic [   CAR_W-1:0] grid_carrier;
  logic [PSHIFT_W-1:0] beat_phase;
  logic [  GRID_W-1:0] beat_grid;
  logic [   CAR_W-1:0] beat_grid_carrier;
  logic                beat_has_right;
  logic [     CAR_W:0] next_grid_carrier;
  logic                least_squares;
  logic [  GRID_W-1:0] window_start;
  logic [  GRID_W-1:0] beat_window_start;
  logic                next_has_six;
  logic [   TAP_W-1:0] beat_tap;

  assign beat_phase = in_sop ? '0 : phase;
  assign beat_grid = in_sop ? '0 : grid;
  assign beat_grid_carrier = in_sop ? '0 : grid_carrier;
  assign next_grid_carrier = (CAR_W + 1)'(beat_grid_carrier) + (CAR_W + 1)'(pitch);
  assign beat_has_right = (next_grid_carrier <= (CAR_W + 1)'(last_carrier));
  assign in_grid = beat_grid;

  // Window of 12 grid values, held inside the grid at both band edges
  assign least_squares = (pitch == PSHIFT_W'(LS_PITCH));
  assign beat_window_start = in_sop ? '0 : window_start;
  assign next_has_six      = next_grid_carrier + (CAR_W + 1)'(pitch) * (CAR_W + 1)'(6)
                          <= (CAR_W + 1)'(last_carrier);

  always_comb begin
    if (least_squares) begin
      beat_tap = TAP_W'(beat_grid - beat_window_start);
    end else begin
      beat_tap = beat_has_right ? TAP_W'(TAPS - 2) : TAP_W'(TAPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase        <= '0;
      grid         <= '0;
      grid_carrier <= '0;
      window_start <= '0;
    end else if (in_valid) begin
      if (in_carrier_last && beat_phase == pitch - 1'b1) begin
        phase <= '0;
        grid <= beat_grid + 1'b1;
        grid_carrier <= CAR_W'(next_grid_carrier);
        window_start <= (beat_grid >= GRID_W'(4) && next_has_six) ? beat_grid - GRID_W'(4)
                                                                  : beat_window_start;
      end else begin
        phase        <= in_carrier_last ? beat_phase + 1'b1 : beat_phase;
        grid         <= beat_grid;
        grid_carrier <= beat_grid_carrier;
        window_start <= beat_window_start;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot store, one read per grid carrier and one write-back
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    grid_value_t       value;
  } write_back_t;

  logic                                    event_now;
  logic                                    event_write;
  grid_value_t                             pilot_value;
  logic        [BRANCHES-1:0][STORE_W-1:0] store_rdata;
  logic        [BRANCHES-1:0]              write_back_push;
  write_back_t                             write_back_entry;
  logic        [BRANCHES-1:0]              write_back_pending;
  logic        [BRANCHES-1:0]              write_back_busy;

  assign event_now = in_valid && (beat_phase == '0);
  assign event_write = event_now && in_sp;
  assign grid_ack             = grid_rd && !(event_now && (in_branch == grid_branch))
                              && !write_back_pending[grid_branch];

  assign pilot_value.exponent = HEXP_W'(in_exponent) + HEXP_W'(2);
  assign pilot_value.i = pilot_mantissa(in_i, in_sp_sign);
  assign pilot_value.q = pilot_mantissa(in_q, in_sp_sign);

  // Rotated entries go back into the store in cycles the pass leaves free
  for (genvar b = 0; b < BRANCHES; b++) begin : g_store
    logic                                         pass_access;
    logic                                         grid_access;
    logic                                         write_back;
    logic                                         write_back_empty;
    logic                                         write_back_full;
    write_back_t                                  write_back_head;
    logic        [                    GRID_W-1:0] address;
    logic        [$clog2(WRITE_BACK_DEPTH+1)-1:0] write_back_count;

    assign pass_access = event_now && (in_branch == BRANCH_W'(b));
    assign grid_access = grid_ack && (grid_branch == BRANCH_W'(b));
    assign write_back = !write_back_empty && !pass_access;
    assign address = pass_access ? beat_grid : write_back ? write_back_head.grid : grid_addr;

    assign write_back_pending[b] = !write_back_empty;
    assign write_back_busy[b] = !write_back_empty || write_back_push[b];

    jcs_fifo #(
        .WIDTH($bits(write_back_t)),
        .DEPTH(WRITE_BACK_DEPTH)
    ) u_write_back (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .push     (write_back_push[b]),
        .push_data(write_back_entry),
        .full     (write_back_full),
        .pop      (write_back),
        .pop_data (write_back_head),
        .empty    (write_back_empty),
        .count    (write_back_count)
    );

    jcs_ram_sp #(
        .DEPTH(GRID_N),
        .WIDTH(STORE_W)
    ) u_store (
        .clk  (clk),
        .en   (pass_access || write_back || grid_access),
        .we   (write_back),
        .addr (address),
        .wdata(write_back_head.value),
        .rdata(store_rdata[b])
    );
  end

  if (BRANCHES > 1) begin : g_grid_mux
    logic [BRANCH_W-1:0] grid_branch_q;

    always_ff @(posedge clk) begin
      grid_branch_q <= grid_branch;
    end

    assign grid_data = store_rdata[grid_branch_q];
  end else begin : g_grid_one
    assign grid_data = store_rdata[0];
  end

  // ---------------------------------------------------------------------------
  // Grid values of the pass, newest observation per grid carrier
  // ---------------------------------------------------------------------------
  logic                                    event_q;
  logic                                    event_write_q;
  logic        [BRANCH_W-1:0]              event_branch_q;
  logic        [  GRID_W-1:0]              event_grid_q;
  grid_value_t                             event_value_q;
  grid_value_t                             ring           [BRANCHES][RING];
  logic        [BRANCHES-1:0][COUNT_W-1:0] produced;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      event_q <= 1'b0;
    end else begin
      event_q <= event_now;
    end
  end

  always_ff @(posedge clk) begin
    event_write_q  <= event_write;
    event_branch_q <= in_branch;
    event_grid_q   <= beat_grid;
    event_value_q  <= pilot_value;
  end

  // ---------------------------------------------------------------------------
  // Stored entries turned to the current window
  // ---------------------------------------------------------------------------
  // An entry whose turn is zero passes unchanged, with no write-back. A pilot
  // replaces its entry through the write-back queue, because the old entry
  // is read and turned first for the noise measurement.
  typedef struct packed {
    logic                pilot;
    logic                keep;
    logic [BRANCH_W-1:0] branch;
    logic [GRID_W-1:0]   grid;
    grid_value_t         value;
  } rotate_tag_t;

  typedef struct packed {
    logic                keep;
    logic [BRANCH_W-1:0] branch;
    logic [GRID_W-1:0]   grid;
    grid_value_t         value;
  } centre_tag_t;

  typedef struct packed {
    logic        keep;
    beat_t       beat;
    grid_value_t value;
  } back_tag_t;

  // The three rotators carry tags of one width, so that a layout in blocks
  // places one rotator macro three times. A centre tag is a rotate tag
  // without the pilot flag.
  localparam int GRID_TAG_W = $bits(rotate_tag_t);
  localparam int BEAT_TAG_W = $bits(back_tag_t);
  localparam int ROTATE_TAG_W = (BEAT_TAG_W > GRID_TAG_W) ? BEAT_TAG_W : GRID_TAG_W;

  logic                                       fetch_valid;
  logic                                       fetch_write;
  rotate_tag_t                                fetch_tag;
  rotate_tag_t                                rotate_tag;
  grid_value_t                                fetch_value;
  logic        [    BRANCHES-1:0][TURN_W-1:0] turn;
  logic        [      TURN_W-1:0]             fetch_turn;
  logic                                       rotated_valid;
  rotate_tag_t                                rotated_tag;
  logic        [ROTATE_TAG_W-1:0]             rotated_tag_wide;
  grid_value_t                                rotated_value;
  logic                                       rotate_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= event_q;
    end
  end

  always_ff @(posedge clk) begin
    fetch_write      <= event_write_q;
    fetch_tag.pilot  <= event_write_q;
    fetch_tag.keep   <= event_write_q;
    fetch_tag.branch <= event_branch_q;
    fetch_tag.grid   <= event_grid_q;
    fetch_tag.value  <= event_value_q;
    fetch_value      <= grid_value_t'(store_rdata[event_branch_q]);
  end

  // Turn of grid carrier g is turn_start + g * turn_step
  assign fetch_turn = (fetch_tag.grid == '0) ? turn_start[fetch_tag.branch] : turn[fetch_tag.branch];

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      turn[fetch_tag.branch] <= fetch_turn + turn_step[fetch_tag.branch];
    end
  end

  always_comb begin
    rotate_tag = fetch_tag;
    if (!fetch_write && fetch_turn[TURN_W-1-:ROTATE_TURN_W] == '0) begin
      rotate_tag.keep  = 1'b1;
      rotate_tag.value = fetch_value;
    end
  end

  jcs_eq_rotate #(
      .TAG_W(ROTATE_TAG_W)
  ) u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (fetch_valid),
      .in_tag      (ROTATE_TAG_W'(rotate_tag)),
      .in_i        (fetch_value.i),
      .in_q        (fetch_value.q),
      .in_exponent (fetch_value.exponent),
      .in_turn     (fetch_turn[TURN_W-1-:ROTATE_TURN_W]),
      .out_valid   (rotated_valid),
      .out_tag     (rotated_tag_wide),
      .out_i       (rotated_value.i),
      .out_q       (rotated_value.q),
      .out_exponent(rotated_value.exponent),
      .busy        (rotate_busy)
  );

  assign rotated_tag = rotated_tag_wide[GRID_TAG_W-1:0];

  always_comb begin
    write_back_push = '0;
    write_back_push[rotated_tag.branch] = rotated_valid && (!rotated_tag.keep || rotated_tag.pilot);
  end

  assign write_back_entry.grid  = rotated_tag.grid;
  assign write_back_entry.value = rotated_tag.pilot ? rotated_tag.value : rotated_value;

  assign pair_valid             = rotated_valid && rotated_tag.pilot;
  assign pair_branch            = rotated_tag.branch;
  assign pair_new_i             = rotated_tag.value.i;
  assign pair_new_q             = rotated_tag.value.q;
  assign pair_new_exponent      = rotated_tag.value.exponent;
  assign pair_old_i             = rotated_value.i;
  assign pair_old_q             = rotated_value.q;
  assign pair_old_exponent      = rotated_value.exponent;

  // ---------------------------------------------------------------------------
  // Grid values turned to the passband centre
  // ---------------------------------------------------------------------------
  // The paths sit about delay -r after the rotator, so every grid value is
  // turned by -theta(g s) before the filter and the estimate back by
  // theta(k). A zero turn passes the value unchanged.
  logic        [      TURN_W-1:0]             base_negated;
  logic        [      TURN_W-1:0]             grid_rate_high;
  logic        [      TURN_W-1:0]             grid_rate_low;
  logic        [      TURN_W-1:0]             grid_rate_negated;
  logic        [    BRANCHES-1:0][TURN_W-1:0] centre_turn;
  logic        [      TURN_W-1:0]             ring_turn;
  grid_value_t                                ring_value;
  centre_tag_t                                centre_in_tag;
  centre_tag_t                                centre_out_tag;
  logic        [ROTATE_TAG_W-1:0]             centre_out_tag_wide;
  grid_value_t                                centred_value;
  logic                                       centred_valid;
  logic                                       centre_busy;

  // Pass constants, settled long before the first grid value
  always_ff @(posedge clk) begin
    base_negated      <= -centre_base;
    grid_rate_high    <= (pitch[3] ? centre_rate << 3 : '0) + (pitch[2] ? centre_rate << 2 : '0);
    grid_rate_low     <= (pitch[1] ? centre_rate << 1 : '0) + (pitch[0] ? centre_rate : '0);
    grid_rate_negated <= -(grid_rate_high + grid_rate_low);
  end

  assign ring_value = rotated_tag.keep ? rotated_tag.value : rotated_value;
  assign ring_turn  = (rotated_tag.grid == '0) ? base_negated : centre_turn[rotated_tag.branch];

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      centre_turn[rotated_tag.branch] <= ring_turn + grid_rate_negated;
    end
  end

  always_comb begin
    centre_in_tag.keep   = (ring_turn[TURN_W-1-:ROTATE_TURN_W] == '0);
    centre_in_tag.branch = rotated_tag.branch;
    centre_in_tag.grid   = rotated_tag.grid;
    centre_in_tag.value  = ring_value;
  end

  jcs_eq_rotate #(
      .TAG_W(ROTATE_TAG_W)
  ) u_centre (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (rotated_valid),
      .in_tag      (ROTATE_TAG_W'(centre_in_tag)),
      .in_i        (ring_value.i),
      .in_q        (ring_value.q),
      .in_exponent (ring_value.exponent),
      .in_turn     (ring_turn[TURN_W-1-:ROTATE_TURN_W]),
      .out_valid   (centred_valid),
      .out_tag     (centre_out_tag_wide),
      .out_i       (centred_value.i),
      .out_q       (centred_value.q),
      .out_exponent(centred_value.exponent),
      .busy        (centre_busy)
  );

  assign centre_out_tag = centre_out_tag_wide[$bits(centre_tag_t)-1:0];

  always_ff @(posedge clk) begin
    if (centred_valid) begin
      ring[centre_out_tag.branch][centre_out_tag.grid[RING_W-1:0]] <=
          centre_out_tag.keep ? centre_out_tag.value : centred_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (in_valid && in_sop)) begin
      produced <= '0;
    end else if (centred_valid) begin
      produced[centre_out_tag.branch] <= COUNT_W'(centre_out_tag.grid) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beats wait until the grid value to their right is known
  // ---------------------------------------------------------------------------
  localparam int ENTRY_W = $bits(entry_t);

  entry_t                            push_entry;
  entry_t                            front;
  entry_t                            head;
  logic                              head_valid;
  logic   [             COUNT_W-1:0] head_need;
  logic                              fifo_full;
  logic                              fifo_empty;
  logic                              load;
  logic                              pop;
  logic   [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  assign push_entry.beat.eop          = in_eop;
  assign push_entry.beat.carrier_last = in_carrier_last;
  assign push_entry.beat.branch       = in_branch;
  assign push_entry.beat.index        = in_index;
  assign push_entry.beat.y_i          = in_i;
  assign push_entry.beat.y_q          = in_q;
  assign push_entry.beat.y_exponent   = in_exponent;
  assign push_entry.grid              = beat_grid;
  assign push_entry.tap               = beat_tap;
  assign push_entry.phase             = beat_phase;

  jcs_eq_wait #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (in_valid),
      .push_data(push_entry),
      .full     (fifo_full),
      .pop      (load),
      .pop_data (front),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // The head sits in a register of its own, so the release decision does not
  // follow the FIFO read path in the same cycle.
  assign pop  = head_valid && (produced[head.beat.branch] >= head_need);
  assign load = !fifo_empty && (!head_valid || pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid <= 1'b0;
    end else if (load) begin
      head_valid <= 1'b1;
    end else if (pop) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head      <= front;
      head_need <= COUNT_W'(front.grid) + COUNT_W'(TAPS) - COUNT_W'(front.tap);
    end
  end

  // ---------------------------------------------------------------------------
  // Tap window per branch
  // ---------------------------------------------------------------------------
  // taps[b] holds the grid values wend[b] - 12 .. wend[b] - 1 of the pass. It
  // fills from the ring as values arrive and then moves one grid value when a
  // beat needs the next window. Filter rows hold the lower positions only.
  localparam logic [1:0] KIND_UNIT = 2'd0;
  localparam logic [1:0] KIND_TABLE = 2'd1;
  localparam logic [1:0] KIND_LINEAR = 2'd2;
  localparam int MIDDLE_TAP = 5;

  logic        [         1:0]              head_kind;
  logic        [   ROW_W-1:0]              head_row;
  logic                                    head_reverse;
  logic                                    head_mirror;
  logic        [   TAP_W-1:0]              lower_tap;
  logic        [PSHIFT_W-1:0]              lower_phase;
  logic        [BRANCHES-1:0][COUNT_W-1:0] wend;
  logic        [BRANCHES-1:0]              tap_shift;
  grid_value_t                             taps         [BRANCHES][TAPS];
  logic        [ COUNT_W-1:0]              fill_target;

  assign head_mirror = (head.tap > TAP_W'(MIDDLE_TAP))
                    || (head.tap == TAP_W'(MIDDLE_TAP) && head.phase == PSHIFT_W'(2));
  assign lower_tap = head_mirror ? TAP_W'(2 * MIDDLE_TAP) - head.tap : head.tap;
  assign lower_phase = head_mirror ? PSHIFT_W'(LS_PITCH) - head.phase : head.phase;

  always_comb begin
    head_kind    = KIND_UNIT;
    head_reverse = 1'b0;
    if (head.phase != '0) begin
      if (!least_squares) begin
        head_kind = (head.tap == TAP_W'(TAPS - 2)) ? KIND_LINEAR : KIND_UNIT;
      end else if (head.tap != TAP_W'(TAPS - 1)) begin
        head_kind    = KIND_TABLE;
        head_reverse = head_mirror;
      end
    end
    if (lower_tap == TAP_W'(MIDDLE_TAP)) begin
      head_row = ROW_W'(2 * MIDDLE_TAP);
    end else begin
      head_row = ROW_W'({lower_tap, 1'b0} + TAP_W'(lower_phase) - 1'b1);
    end
  end

  // Stage 1, window moves
  logic [COUNT_W-1:0] s1_target;
  logic [        1:0] s1_kind;
  logic [  TAP_W-1:0] s1_tap;
  logic [  ROW_W-1:0] s1_row;
  logic               s1_reverse;
  logic [ FRAC_W-1:0] s1_frac;

  // Stage 2, window read
  logic [        1:0] s2_kind;
  logic [  TAP_W-1:0] s2_tap;
  logic [  ROW_W-1:0] s2_row;
  logic               s2_reverse;
  logic [ FRAC_W-1:0] s2_frac;

  localparam int STAGES = 3;

  logic  [STAGES-1:1] stage_valid;
  beat_t              stage_beat  [STAGES-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:1], pop};
    end
  end

  always_ff @(posedge clk) begin
    stage_beat[1] <= head.beat;
    stage_beat[2] <= stage_beat[1];
    s1_target     <= COUNT_W'(head.grid) + COUNT_W'(TAPS) - COUNT_W'(head.tap);
    s1_kind       <= head_kind;
    s1_tap        <= head.tap;
    s1_row        <= head_row;
    s1_reverse    <= head_reverse;
    s1_frac       <= FRAC_W'(head.phase * pitch_recip);
    s2_kind       <= s1_kind;
    s2_tap        <= s1_tap;
    s2_row        <= s1_row;
    s2_reverse    <= s1_reverse;
    s2_frac       <= s1_frac;
  end

  assign fill_target = least_squares ? COUNT_W'(TAPS) : COUNT_W'(2);

  for (genvar b = 0; b < BRANCHES; b++) begin : g_taps
    logic beat_here;

    assign beat_here = stage_valid[1] && (stage_beat[1].branch == BRANCH_W'(b));
    assign tap_shift[b] = (produced[b] > wend[b])
                       && ((wend[b] < fill_target) || (beat_here && wend[b] < s1_target));

    always_ff @(posedge clk) begin
      if (!rst_n || flush || (in_valid && in_sop)) begin
        wend[b] <= '0;
      end else if (tap_shift[b]) begin
        wend[b] <= wend[b] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (tap_shift[b]) begin
        for (int t = 0; t < TAPS - 1; t++) begin
          taps[b][t] <= taps[b][t+1];
        end
        taps[b][TAPS-1] <= ring[b][wend[b][RING_W-1:0]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation filter
  // ---------------------------------------------------------------------------
  logic        [  TAPS-1:0][STORE_W-1:0] filter_taps;
  beat_t                                 filter_beat;
  logic                                  filter_valid;
  logic signed [  HM_W-1:0]              filter_i;
  logic signed [  HM_W-1:0]              filter_q;
  logic        [HEXP_W-1:0]              filter_exponent;
  logic                                  interp_busy;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      filter_taps[t] = taps[stage_beat[2].branch][t];
    end
  end

  jcs_eq_interp #(
      .TAG_W($bits(beat_t))
  ) u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (stage_valid[2]),
      .in_tag      (stage_beat[2]),
      .in_taps     (filter_taps),
      .in_kind     (s2_kind),
      .in_tap      (s2_tap),
      .in_row      (s2_row),
      .in_reverse  (s2_reverse),
      .in_mu       (HM_W'(s2_frac >> 2)),
      .out_valid   (filter_valid),
      .out_tag     (filter_beat),
      .out_i       (filter_i),
      .out_q       (filter_q),
      .out_exponent(filter_exponent),
      .busy        (interp_busy)
  );

  // ---------------------------------------------------------------------------
  // Estimate turned back from the passband centre
  // ---------------------------------------------------------------------------
  logic                           back_first;
  logic        [      TURN_W-1:0] back_sum;
  logic        [      TURN_W-1:0] back_turn;
  back_tag_t                      back_in_tag;
  back_tag_t                      back_out_tag;
  logic        [ROTATE_TAG_W-1:0] back_out_tag_wide;
  grid_value_t                    back_value;
  logic                           back_busy;

  assign back_turn = back_first ? centre_base : back_sum;

  // Carriers leave in ascending index, so the turn steps once per carrier
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      back_first <= 1'b1;
    end else if (filter_valid) begin
      back_first <= filter_beat.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (filter_valid) begin
      back_sum <= filter_beat.carrier_last ? back_turn + centre_rate : back_turn;
    end
  end

  always_comb begin
    back_in_tag.keep           = (back_turn[TURN_W-1-:ROTATE_TURN_W] == '0);
    back_in_tag.beat           = filter_beat;
    back_in_tag.value.i        = filter_i;
    back_in_tag.value.q        = filter_q;
    back_in_tag.value.exponent = filter_exponent;
  end

  jcs_eq_rotate #(
      .TAG_W(ROTATE_TAG_W)
  ) u_back (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (filter_valid),
      .in_tag      (ROTATE_TAG_W'(back_in_tag)),
      .in_i        (filter_i),
      .in_q        (filter_q),
      .in_exponent (filter_exponent),
      .in_turn     (back_turn[TURN_W-1-:ROTATE_TURN_W]),
      .out_valid   (out_valid),
      .out_tag     (back_out_tag_wide),
      .out_i       (back_value.i),
      .out_q       (back_value.q),
      .out_exponent(back_value.exponent),
      .busy        (back_busy)
  );

  assign back_out_tag = back_out_tag_wide[BEAT_TAG_W-1:0];

  assign out_h_i = back_out_tag.keep ? back_out_tag.value.i : back_value.i;
  assign out_h_q = back_out_tag.keep ? back_out_tag.value.q : back_value.q;
  assign out_h_exponent = back_out_tag.keep ? back_out_tag.value.exponent : back_value.exponent;
  assign out_eop = back_out_tag.beat.eop;
  assign out_carrier_last = back_out_tag.beat.carrier_last;
  assign out_branch = back_out_tag.beat.branch;
  assign out_index = back_out_tag.beat.index;
  assign out_y_i = back_out_tag.beat.y_i;
  assign out_y_q = back_out_tag.beat.y_q;
  assign out_y_exponent = back_out_tag.beat.y_exponent;

  assign busy = !fifo_empty || head_valid || event_q || fetch_valid || rotate_busy
             || (|write_back_busy) || (|stage_valid) || interp_busy || centre_busy || back_busy;

endmodule
