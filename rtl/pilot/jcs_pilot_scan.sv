// =============================================================================
// jcs_pilot_scan.sv : delay-profile path scanner
// =============================================================================
module jcs_pilot_scan
  import jcs_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [  GRID_W-1:0] in_index,
    input  logic                       in_last,
    input  logic signed [   FFT_W-1:0] in_i,
    input  logic signed [   FFT_W-1:0] in_q,
    input  logic        [         7:0] threshold,
    input  mode_e                      mode,
    input  logic        [PSHIFT_W-1:0] shift,
    input  logic        [         2:0] period,
    input  logic        [         1:0] span,
    input  logic        [BRANCH_W-1:0] branch,
    input  logic                       pair,
    input  logic        [   SYM_W-1:0] symbol,
    input  logic        [   ACC_W-1:0] acc,
    input  logic                       landing_valid,
    input  logic        [   SYM_W-1:0] landing,
    input  logic                       record,
    input  logic        [   SYM_W-1:0] record_symbol,
    input  logic signed [  TERR_W-1:0] record_terr,
    input  logic                       record_terr_ok,
    input  logic                       taken,
    output logic                       result_new,
    output logic signed [ SHIFT_W-1:0] first,
    output logic signed [ SHIFT_W-1:0] last
);

  localparam int PW = 18;  // stored power, top bits of i^2 + q^2
  localparam int SQ_IN = 16;
  localparam int SQ_W = 2 * SQ_IN;
  localparam int THR_W = PW + 8;
  localparam int HALF = GRID_N / 2;
  localparam int DW = 16;
  localparam int QW = 14;
  localparam int BW = GRID_W + 3;  // path extents of the union, bins
  localparam int MOVE_W = ACC_W + PSHIFT_W + 1;
  localparam int HOLD_W = TERR_W + PSHIFT_W;  // terr * shift
  localparam int POINT_W = HOLD_W - 10;  // held point and its distance, points
  localparam int FOLD_STEPS = POINT_W - GRID_W;

  // ---------------------------------------------------------------------------
  // Pass 1: power, store and strongest point
  // ---------------------------------------------------------------------------
  logic                     p1_valid;
  logic                     p2_valid;
  logic                     p3_valid;
  logic        [GRID_W-1:0] p1_index;
  logic        [GRID_W-1:0] p2_index;
  logic        [GRID_W-1:0] p3_index;
  logic                     p1_last;
  logic                     p2_last;
  logic                     p3_last;
  logic signed [ SQ_IN-1:0] p1_i;
  logic signed [ SQ_IN-1:0] p1_q;
  logic        [  SQ_W-1:0] p2_sq_i;
  logic        [  SQ_W-1:0] p2_sq_q;
  logic        [    PW-1:0] p3_power;
  logic        [    SQ_W:0] power_sum;

  assign power_sum = (SQ_W + 1)'(p2_sq_i) + (SQ_W + 1)'(p2_sq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= in_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_index <= in_index;
    p1_last  <= in_last;
    p1_i     <= SQ_IN'(in_i >>> (FFT_W - SQ_IN));
    p1_q     <= SQ_IN'(in_q >>> (FFT_W - SQ_IN));
    p2_index <= p1_index;
    p2_last  <= p1_last;
    p2_sq_i  <= SQ_W'(p1_i * p1_i);
    p2_sq_q  <= SQ_W'(p1_q * p1_q);
    p3_index <= p2_index;
    p3_last  <= p2_last;
    p3_power <= PW'(power_sum >> (SQ_W + 1 - PW));
  end

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_COLLECT,
    SCAN_SWEEP,
    SCAN_CENTRE,
    SCAN_UNION,
    SCAN_CONVERT
  } scan_e;

  scan_e                state;
  logic  [      PW-1:0] peak;
  mode_e                held_mode;
  logic  [PSHIFT_W-1:0] held_shift;
  logic  [         2:0] held_period;
  logic  [         1:0] held_span;
  logic  [BRANCH_W-1:0] held_branch;
  logic                 held_pair;
  logic  [   SYM_W-1:0] held_symbol;
  logic  [   ACC_W-1:0] held_acc;
  logic  [  GRID_W-1:0] peak_index;
  logic  [   THR_W-1:0] peak_threshold;

  // ---------------------------------------------------------------------------
  // Pass 2: one sweep in delay order around the strongest point
  // ---------------------------------------------------------------------------
  // A profile from the newest k of P symbols repeats every GRID_N k / P bins,
  // so the sweep covers one period centred on the strongest bin.
  function automatic logic [GRID_W:0] sweep_half(logic [2:0] p, logic [1:0] k);
    case ({
      p, k
    })
      {3'd2, 2'd1} : return (GRID_W + 1)'(HALF / 2);
      {3'd3, 2'd1} : return (GRID_W + 1)'(HALF / 3);
      {3'd3, 2'd2} : return (GRID_W + 1)'(2 * HALF / 3);
      {3'd4, 2'd1} : return (GRID_W + 1)'(HALF / 4);
      {3'd4, 2'd2} : return (GRID_W + 1)'(HALF / 2);
      {3'd4, 2'd3} : return (GRID_W + 1)'(3 * HALF / 4);
      default:       return (GRID_W + 1)'(HALF);
    endcase
  endfunction

  logic [  GRID_W:0] half_span;
  logic [  GRID_W:0] sweep_first;
  logic [  GRID_W:0] sweep_end;
  logic [  GRID_W:0] sweep;
  logic              sweep_read;
  logic [       1:0] read_pipe;
  logic [GRID_W-1:0] read_offset  [2];
  logic [    PW-1:0] ram_rdata;
  logic [    PW-1:0] read_power;
  logic              found;
  logic [GRID_W-1:0] first_offset;
  logic [GRID_W-1:0] last_offset;
  logic              significant;
  logic              ram_en;
  logic              ram_we;
  logic [GRID_W-1:0] ram_addr;

  assign sweep_first = (GRID_W + 1)'(HALF) - half_span;
  assign sweep_end = (GRID_W + 1)'(HALF) + half_span;
  assign sweep_read = (state == SCAN_SWEEP) && (sweep < sweep_end);
  assign significant = ({read_power, 8'd0} >= peak_threshold);
  assign ram_en = p3_valid || sweep_read;
  assign ram_we = p3_valid;
  assign ram_addr = p3_valid ? p3_index : (peak_index + GRID_W'(HALF) + sweep[GRID_W-1:0]);

  jcs_ram_sp #(
      .DEPTH(GRID_N),
      .WIDTH(PW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(p3_power),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    read_power     <= ram_rdata;
    read_offset[0] <= sweep[GRID_W-1:0];
    read_offset[1] <= read_offset[0];
  end

  // ---------------------------------------------------------------------------
  // Reference point: the point that the timing error holds
  // ---------------------------------------------------------------------------
  // The records of the last two symbols are kept, because the record of the
  // next symbol can be formed while the profile arrives. They are looked up
  // at the last point, by which the record of the source symbol is formed
  // (the pilot checker asserts it).
  localparam int FOLD_START = 7;
  localparam int FOLD_END = FOLD_START + FOLD_STEPS;
  localparam int REFER_DONE = FOLD_END + 2;

  logic        [        1:0] record_valid;
  logic        [  SYM_W-1:0] record_symbols[2];
  logic signed [ TERR_W-1:0] record_errors [2];
  logic        [        1:0] record_ok;
  logic signed [ TERR_W-1:0] source_terr;
  logic signed [ HOLD_W-1:0] held_product;
  logic                      held_negative;
  logic        [ HOLD_W-1:0] held_size;
  logic        [POINT_W-1:0] held_round;
  logic signed [POINT_W-1:0] held_point;
  logic signed [POINT_W-1:0] peak_offset;
  logic signed [POINT_W-1:0] peak_distance;
  logic        [        4:0] refer_step;
  logic                      fold_negative;
  logic        [POINT_W-1:0] fold_rest;
  logic        [POINT_W-1:0] fold_divisor;
  logic        [   GRID_W:0] full_span;
  logic signed [   GRID_W:0] centre;
  logic                      centre_valid;
  logic        [ GRID_W-1:0] point_index;
  logic signed [   GRID_W:0] own_first;
  logic signed [   GRID_W:0] own_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= '0;
    end else if (record) begin
      record_valid <= {record_valid[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      record_symbols[0] <= record_symbol;
      record_symbols[1] <= record_symbols[0];
      record_errors[0]  <= record_terr;
      record_errors[1]  <= record_errors[0];
      record_ok         <= {record_ok[0], record_terr_ok};
    end
  end

  always_ff @(posedge clk) begin
    if ((state == SCAN_COLLECT) && p3_valid && p3_last) begin
      if (record_valid[0] && (record_symbols[0] == held_symbol)) begin
        source_terr <= record_ok[0] ? record_errors[0] : '0;
      end else if (record_valid[1] && (record_symbols[1] == held_symbol)) begin
        source_terr <= record_ok[1] ? record_errors[1] : '0;
      end else begin
        source_terr <= '0;
      end
    end
  end

  // Held point -terr * shift / 2^(12 + mode) in points, rounded half away
  // from zero, and its distance from the strongest point plus h
  assign full_span = half_span << 1;

  always_ff @(posedge clk) begin
    held_product <= HOLD_W'(source_terr) * $signed({1'b0, held_shift});
    held_negative <= held_product[HOLD_W-1];
    held_size <= held_product[HOLD_W-1] ? HOLD_W'(-held_product) : HOLD_W'(held_product);
    held_round    <= POINT_W'((held_size + (HOLD_W'(1) << (11 + int'(held_mode)))) >>
                              (12 + int'(held_mode)));
    held_point <= held_negative ? $signed(held_round) : -$signed(held_round);
    peak_offset <= $signed(POINT_W'(half_span)) - $signed(POINT_W'(peak_index));
    peak_distance <= held_point + peak_offset;
  end

  // The distance is folded into one period 2h by restoring subtraction of
  // 2h * 2^k, and c = (distance mod 2h) - h lies in [-h, h)
  always_ff @(posedge clk) begin
    if ((state != SCAN_SWEEP) && (state != SCAN_CENTRE)) begin
      refer_step <= '0;
    end else if (refer_step != 5'(REFER_DONE)) begin
      refer_step <= refer_step + 1'b1;
    end
    if (refer_step == 5'(FOLD_START)) begin
      fold_negative <= peak_distance[POINT_W-1];
      fold_rest <= peak_distance[POINT_W-1] ? POINT_W'(-peak_distance) : POINT_W'(peak_distance);
      fold_divisor <= POINT_W'(full_span) << (FOLD_STEPS - 1);
    end else if ((refer_step > 5'(FOLD_START)) && (refer_step <= 5'(FOLD_END))) begin
      if (fold_rest >= fold_divisor) begin
        fold_rest <= fold_rest - fold_divisor;
      end
      fold_divisor <= fold_divisor >> 1;
    end else if (refer_step == 5'(FOLD_END + 1)) begin
      if (fold_negative && (fold_rest != '0)) begin
        fold_rest <= POINT_W'(full_span) - fold_rest;
      end
    end
    if (refer_step == 5'(REFER_DONE)) begin
      centre <= $signed((GRID_W + 1)'(fold_rest)) - $signed(half_span);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      centre_valid <= 1'b0;
    end else begin
      centre_valid <= (state == SCAN_CENTRE) && (refer_step == 5'(REFER_DONE));
    end
  end

  always_ff @(posedge clk) begin
    if (centre_valid) begin
      point_index <= peak_index + GRID_W'(centre);
      own_first   <= $signed({1'b0, first_offset}) - (GRID_W + 1)'(HALF) - centre;
      own_last    <= $signed({1'b0, last_offset}) - (GRID_W + 1)'(HALF) - centre;
    end
  end

  // ---------------------------------------------------------------------------
  // Union with the other branch
  // ---------------------------------------------------------------------------
  // Each profile is kept per branch. A profile of a pair symbol is reported
  // with the extents of both branches, the other branch's profile taken from
  // one or two symbols before, moved by the window movement since then and
  // measured from the reference point of branch 0.
  logic        [MAX_BRANCHES-1:0] kept_valid;
  logic        [MAX_BRANCHES-1:0] kept_clean;
  logic        [       SYM_W-1:0] kept_symbol    [MAX_BRANCHES];
  logic        [       ACC_W-1:0] kept_acc       [MAX_BRANCHES];
  logic        [      GRID_W-1:0] kept_point     [MAX_BRANCHES];
  logic signed [        GRID_W:0] kept_first     [MAX_BRANCHES];
  logic signed [        GRID_W:0] kept_last      [MAX_BRANCHES];
  mode_e                          kept_mode      [MAX_BRANCHES];
  logic        [    PSHIFT_W-1:0] kept_shift     [MAX_BRANCHES];
  logic        [             2:0] kept_period    [MAX_BRANCHES];

  logic        [             3:0] union_step;
  logic                           union_done;
  logic                           union_report;
  logic        [    BRANCH_W-1:0] other;
  logic        [       SYM_W-1:0] age;
  logic        [       SYM_W-1:0] since_landing;
  logic        [             2:0] span_symbols;
  logic                           own_clean;
  logic                           other_usable;
  logic signed [       ACC_W-1:0] acc_change;
  logic signed [          BW-1:0] first_bins;
  logic signed [          BW-1:0] last_bins;
  logic signed [      MOVE_W-1:0] move_product;
  logic signed [      MOVE_W-1:0] move_rounded;
  logic        [      GRID_W-1:0] move;
  logic                           move_far;
  logic        [      GRID_W-1:0] other_point;
  logic signed [      GRID_W-1:0] point_distance;
  logic                           point_near;
  logic signed [          BW-1:0] other_first;
  logic signed [          BW-1:0] other_last;
  logic signed [          BW-1:0] union_first;
  logic signed [          BW-1:0] union_last;
  logic signed [          BW-1:0] origin;
  logic signed [          BW-1:0] span_limit;

  assign other = held_branch ^ BRANCH_W'(1);
  assign span_symbols  = ((held_span == '0) || (3'(held_span) >= held_period)) ? held_period :
                                                                                 3'(held_span);
  assign own_clean = !landing_valid || (since_landing >= SYM_W'(span_symbols));
  assign other_usable  = kept_valid[other] && kept_clean[other] && (age != '0) &&
                         (age <= SYM_W'(2)) && (kept_mode[other] == held_mode) &&
                         (kept_shift[other] == held_shift) && (kept_period[other] == held_period);
  assign union_done = (union_step == 4'd7);
  assign span_limit = $signed(BW'(half_span));

  // A pass moved by d samples against the signal shows its paths d samples
  // earlier, which is d * shift / 2^mode bins
  always_ff @(posedge clk) begin
    if (state != SCAN_UNION) begin
      union_step <= '0;
    end else if (!union_done) begin
      union_step <= union_step + 1'b1;
    end
    age <= held_symbol - kept_symbol[other];
    since_landing <= held_symbol - landing;
    acc_change <= $signed(held_acc - kept_acc[other]);
    move_product <= MOVE_W'(acc_change) * $signed({1'b0, held_shift});
    move_rounded <= (move_product + $signed(
        MOVE_W'(1) << (int'(held_mode) + 11)
    )) >>> (int'(held_mode) + 12);
    move <= GRID_W'(-move_rounded);
    move_far <= (move_rounded >= MOVE_W'(HALF)) || (move_rounded <= -MOVE_W'(HALF));
    other_point <= kept_point[other] + move;
    point_distance <= $signed(other_point - point_index);
    point_near <= (BW'(point_distance) <= span_limit) && (BW'(point_distance) >= -span_limit);
    other_first <= BW'(point_distance) + BW'(kept_first[other]);
    other_last <= BW'(point_distance) + BW'(kept_last[other]);
    union_first <= (other_first < BW'(own_first)) ? other_first : BW'(own_first);
    union_last <= (other_last > BW'(own_last)) ? other_last : BW'(own_last);
    origin <= (held_branch == '0) ? '0 : BW'(point_distance);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= '0;
    end else if ((state == SCAN_UNION) && union_done) begin
      kept_valid[held_branch] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == SCAN_UNION) && union_done) begin
      kept_clean[held_branch]  <= own_clean;
      kept_symbol[held_branch] <= held_symbol;
      kept_acc[held_branch]    <= held_acc;
      kept_point[held_branch]  <= point_index;
      kept_first[held_branch]  <= own_first;
      kept_last[held_branch]   <= own_last;
      kept_mode[held_branch]   <= held_mode;
      kept_shift[held_branch]  <= held_shift;
      kept_period[held_branch] <= held_period;
      if (held_pair) begin
        first_bins <= union_first - origin;
        last_bins  <= union_last - origin;
      end else begin
        first_bins <= BW'(own_first);
        last_bins  <= BW'(own_last);
      end
    end
  end

  assign union_report = !held_pair || (other_usable && !move_far && point_near);

  // ---------------------------------------------------------------------------
  // Conversion from bins to samples: bins * 2^mode / shift, rounded
  // ---------------------------------------------------------------------------
  logic          conv_start;
  logic          conv_done;
  logic          conv_second;
  logic [QW-1:0] conv_quotient;
  logic          conv_overflow;
  logic [DW-1:0] conv_dividend;
  logic [BW-1:0] conv_mag;
  logic [  QW:0] conv_round;

  assign conv_mag   = conv_second ? (last_bins[BW-1] ? -last_bins : last_bins) :
                                    (first_bins[BW-1] ? -first_bins : first_bins);
  assign conv_round = ((QW + 1)'(conv_quotient) + 1'b1) >> 1;

  assign conv_dividend = DW'(conv_mag) << (int'(held_mode) + 1);

  jcs_pilot_div #(
      .DW(DW),
      .VW(PSHIFT_W),
      .QW(QW)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (conv_start),
      .dividend(conv_dividend),
      .divisor (held_shift),
      .done    (conv_done),
      .quotient(conv_quotient),
      .overflow(conv_overflow)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= SCAN_IDLE;
      result_new  <= 1'b0;
      read_pipe   <= '0;
      conv_start  <= 1'b0;
      conv_second <= 1'b0;
      found       <= 1'b0;
    end else begin
      read_pipe  <= {read_pipe[0], sweep_read};
      conv_start <= 1'b0;
      if (taken) begin
        result_new <= 1'b0;
      end
      if (p3_valid && (state != SCAN_COLLECT)) begin
        state       <= SCAN_COLLECT;
        found       <= 1'b0;
        conv_second <= 1'b0;
      end else begin
        case (state)
          SCAN_COLLECT: begin
            if (p3_valid && p3_last) begin
              state <= SCAN_SWEEP;
            end
          end
          SCAN_SWEEP: begin
            if (read_pipe[1] && significant) begin
              found <= 1'b1;
            end
            if ((sweep >= sweep_end) && (read_pipe == '0)) begin
              state <= SCAN_CENTRE;
            end
          end
          SCAN_CENTRE: begin
            if (centre_valid) begin
              state <= SCAN_UNION;
            end
          end
          SCAN_UNION: begin
            if (union_done) begin
              if (union_report) begin
                state       <= SCAN_CONVERT;
                conv_start  <= 1'b1;
                conv_second <= 1'b0;
              end else begin
                state <= SCAN_IDLE;
              end
            end
          end
          SCAN_CONVERT: begin
            if (conv_done) begin
              if (!conv_second) begin
                conv_second <= 1'b1;
                conv_start  <= 1'b1;
              end else begin
                state       <= SCAN_IDLE;
                conv_second <= 1'b0;
                result_new  <= 1'b1;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // The conversion and the sweep use the parameters of the profile's first point
  always_ff @(posedge clk) begin
    if (p3_valid && (state != SCAN_COLLECT)) begin
      held_mode   <= mode;
      held_shift  <= shift;
      held_period <= period;
      held_span   <= span;
      held_branch <= branch;
      held_pair   <= pair;
      held_symbol <= symbol;
      held_acc    <= acc;
    end
    half_span <= sweep_half(held_period, held_span);
  end

  always_ff @(posedge clk) begin
    if (p3_valid && (state != SCAN_COLLECT)) begin
      peak       <= p3_power;
      peak_index <= p3_index;
    end else if (p3_valid && (p3_power > peak)) begin
      peak       <= p3_power;
      peak_index <= p3_index;
    end
    peak_threshold <= THR_W'(peak) * THR_W'(threshold);
    if (state != SCAN_SWEEP) begin
      sweep <= sweep_first;
    end else if (sweep_read) begin
      sweep <= sweep + 1'b1;
    end
    if (state == SCAN_SWEEP && read_pipe[1] && significant) begin
      if (!found) begin
        first_offset <= read_offset[1];
      end
      last_offset <= read_offset[1];
    end
  end

  logic signed [SHIFT_W-1:0] conv_value;

  localparam logic [QW:0] CONV_MAX = (QW + 1)'((1 << (SHIFT_W - 1)) - 1);

  assign conv_value = (conv_overflow || (conv_round > CONV_MAX)) ? SHIFT_W'(CONV_MAX) :
                                                                   SHIFT_W'(conv_round);

  always_ff @(posedge clk) begin
    if (state == SCAN_CONVERT && conv_done) begin
      if (!conv_second) begin
        first <= first_bins[BW-1] ? -conv_value : conv_value;
      end else begin
        last <= last_bins[BW-1] ? -conv_value : conv_value;
      end
    end
  end

endmodule
