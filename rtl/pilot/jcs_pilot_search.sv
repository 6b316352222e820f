// =============================================================================
// jcs_pilot_search.sv : integer offset search and pilot pattern energies
// =============================================================================
module jcs_pilot_search
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  sym_t                       sym,
    input  logic        [BRANCH_W-1:0] primary,
    input  logic                       in_valid,
    input  car_rec_t                   in_rec,
    input  logic        [   MAG_W-1:0] in_mag,
    output logic                       done,
    output logic signed [  IOFF_W-1:0] ioff,
    output logic                       ioff_sure,
    output logic        [         1:0] phase,
    output logic                       phase_sure,
    output logic        [ENERGY_W-1:0] energy_sp   [MAX_BRANCHES],
    output logic        [ COUNT_W-1:0] count_sp    [MAX_BRANCHES],
    output logic        [ENERGY_W-1:0] energy_other[MAX_BRANCHES],
    output logic        [ COUNT_W-1:0] count_other [MAX_BRANCHES]
);

  localparam int CAND_W = $clog2(CANDIDATES + 1);
  localparam int RESIDUES = 1 << SPACING_W;
  localparam int POW_IN = POW_W / 2;
  localparam int INDEX_W = AMAG_W;  // one searched carrier per index
  localparam int TOTAL_W = INDEX_W + ORD_W + 3;  // 256 entries, eight symbols

  // ---------------------------------------------------------------------------
  // Magnitude aligned to the block exponent of the lead branch
  // ---------------------------------------------------------------------------
  // A branch with a higher exponent is shifted left by at most ALIGN_UP and
  // saturates beyond, a branch with a lower one is shifted right.
  logic                     a_valid;
  car_rec_t                 a_rec;
  logic        [AMAG_W-1:0] a_mag;
  logic        [ EXP_W-1:0] lead_exponent;
  logic signed [   EXP_W:0] exp_gap;

  assign exp_gap = $signed(
      {1'b0, in_rec.exponent}
  ) - $signed(
      {1'b0, in_rec.sos ? in_rec.exponent : lead_exponent}
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_rec.sos) begin
      lead_exponent <= in_rec.exponent;
    end
    a_rec <= in_rec;
    if (exp_gap > $signed((EXP_W + 1)'(ALIGN_UP))) begin
      a_mag <= '1;
    end else if (exp_gap >= 0) begin
      a_mag <= AMAG_W'(in_mag) << exp_gap;
    end else begin
      a_mag <= AMAG_W'(in_mag) >> (-exp_gap);
    end
  end

  // ---------------------------------------------------------------------------
  // Searched branch
  // ---------------------------------------------------------------------------
  // The search takes the primary branch alone when the symbol carries it, and
  // the lead branch otherwise. Adding a noise-only branch would raise every
  // score by the same amount and pull both margins towards one.
  logic [BRANCH_W-1:0] search_branch;
  logic [BRANCH_W-1:0] sos_branch;
  logic                take;

  assign sos_branch = sym.desc.branches[primary] ? primary : a_rec.branch;
  assign take = (a_rec.branch == (a_rec.sos ? sos_branch : search_branch));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_branch <= '0;
    end else if (a_valid && a_rec.sos) begin
      search_branch <= sos_branch;
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude per carrier index of the searched branch
  // ---------------------------------------------------------------------------
  logic               push;
  logic               push_cp;
  logic [INDEX_W-1:0] push_value;
  logic [INDEX_W-1:0] partial;
  logic               partial_cp;
  logic               final_push;
  logic               flushing;
  logic [        4:0] flush_count;
  logic               run_freq;

  assign run_freq = (sym.state == ST_FREQ);

  // An index is complete when the next one starts, or one cycle after the
  // end of the symbol, whatever branches the symbol carries. The searched
  // branch has at most one carrier per index, so no sum is needed.
  always_ff @(posedge clk) begin
    if (a_valid) begin
      if (a_rec.first) begin
        partial    <= take ? a_mag : '0;
        partial_cp <= a_rec.cp;
      end else if (take) begin
        partial <= a_mag;
      end
    end
    if (flushing && !final_push) begin
      push_value <= '0;
      push_cp    <= 1'b0;
    end else begin
      push_value <= partial;
      push_cp    <= partial_cp;
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitudes of SPAN + 1 indices and table flags of 2 * SPAN + 1
  // ---------------------------------------------------------------------------
  // When index k + SPAN enters, the magnitude of index k is added to the
  // score of every candidate d whose entry k - d is in the table, so each
  // score sums the magnitudes of its entries shifted by d. Sixteen zero
  // entries flush the band edge. The magnitudes are not cleared, because an
  // entry pushed before the symbol is marked unused and adds nothing.
  logic [   INDEX_W-1:0] history      [SPAN+1];
  logic [        SPAN:0] history_used;
  logic [CANDIDATES-1:0] cp_history;
  logic                  pushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push        <= 1'b0;
      pushed      <= 1'b0;
      final_push  <= 1'b0;
      flushing    <= 1'b0;
      flush_count <= '0;
    end else begin
      push       <= a_valid && a_rec.first && !a_rec.sos;
      pushed     <= push;
      final_push <= a_valid && a_rec.eos;
      if (final_push) begin
        push        <= 1'b1;
        flushing    <= 1'b1;
        flush_count <= 5'(SPAN - 1);
      end else if (flushing) begin
        push        <= 1'b1;
        flush_count <= flush_count - 1'b1;
        flushing    <= (flush_count != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_used <= '0;
    end else if (a_valid && a_rec.sos) begin
      history_used <= '0;
    end else if (push) begin
      history_used <= {history_used[SPAN-1:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_rec.sos) begin
      cp_history <= '0;
    end else if (push) begin
      history[0] <= push_value;
      for (int age = 1; age <= SPAN; age++) begin
        history[age] <= history[age-1];
      end
      cp_history <= {cp_history[CANDIDATES-2:0], push_cp};
    end
  end

  // ---------------------------------------------------------------------------
  // Scores summed over the FREQ symbols of one attempt
  // ---------------------------------------------------------------------------
  // The scores are kept from one FREQ symbol to the next while the windows
  // follow each other without a break and in the same mode, because the
  // integer offset cannot change before the loop accepts it. Any descriptor
  // break, the first window after a confirmation included, starts again.
  logic              last_freq;
  logic  [SYM_W-1:0] last_symbol;
  mode_e             last_mode;
  logic              carry_on;
  logic              summed_max;
  logic  [      2:0] summed;

  assign carry_on = run_freq && last_freq && (sym.desc.symbol == last_symbol + 1'b1) &&
                    (sym.desc.mode == last_mode) && !sym.desc.disc.restart &&
                    !sym.desc.disc.drop && !sym.desc.disc.commit &&
                    !sym.desc.disc.branch_set && !sym.desc.disc.timing && !summed_max;
  assign summed_max = (summed == 3'd7);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_freq <= 1'b0;
      summed    <= '0;
    end else if (a_valid && a_rec.sos) begin
      last_freq <= run_freq;
      summed    <= carry_on ? summed + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_rec.sos) begin
      last_symbol <= sym.desc.symbol;
      last_mode   <= sym.desc.mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Scores
  // ---------------------------------------------------------------------------
  logic [TOTAL_W-1:0] score[CANDIDATES];

  always_ff @(posedge clk) begin
    if (a_valid && a_rec.sos && !carry_on) begin
      for (int c = 0; c < CANDIDATES; c++) begin
        score[c] <= '0;
      end
    end else if (pushed && run_freq) begin
      for (int c = 0; c < CANDIDATES; c++) begin
        if (cp_history[c] && history_used[SPAN]) begin
          score[c] <= score[c] + TOTAL_W'(history[SPAN]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier power and residue energies
  // ---------------------------------------------------------------------------
  // The energy of candidate pattern j is the energy of residue j * shift, so
  // the patterns read the residue sums and keep none of their own.
  logic [    POW_W-1:0] power;
  logic                 power_valid;
  logic                 power_sp;
  logic                 power_other;
  logic [SPACING_W-1:0] power_residue;
  logic [ BRANCH_W-1:0] power_branch;
  logic                 power_take;
  logic [ ENERGY_W-1:0] residue_read;
  logic [ RESIDUES-1:0] residue_used;
  logic [SPACING_W-1:0] read_request;
  logic [SPACING_W-1:0] read_address;
  logic [ ENERGY_W-1:0] store_rdata;
  logic [ ENERGY_W-1:0] stored_value;
  logic                 store_we;
  logic [ ENERGY_W-1:0] store_wdata;
  logic                 forward_valid;
  logic [SPACING_W-1:0] forward_address;
  logic [ ENERGY_W-1:0] forward_data;
  logic [   POW_IN-1:0] mag_short;
  logic [ ENERGY_W-1:0] class_energy;
  logic [  COUNT_W-1:0] class_count;
  logic [ ENERGY_W-1:0] class_sum;
  logic [  COUNT_W-1:0] class_count_next;

  assign mag_short = POW_IN'(a_mag >> (MAG_W - POW_IN));

  always_ff @(posedge clk) begin
    power         <= mag_short * mag_short;
    power_sp      <= a_rec.sp;
    power_other   <= !a_rec.sp && !a_rec.cp;
    power_residue <= a_rec.residue;
    power_branch  <= a_rec.branch;
    power_take    <= take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= a_valid;
    end
  end

  // A residue sum counts as zero until it is first written in the symbol, so
  // the sums themselves are never cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residue_used <= '0;
    end else if (a_valid && a_rec.sos) begin
      residue_used <= '0;
    end else if (power_valid && power_take) begin
      residue_used[power_residue] <= 1'b1;
    end
  end

  // Scattered pilots and other carriers share one adder
  // ---------------------------------------------------------------------------
  // Residue sums in a register file
  // ---------------------------------------------------------------------------
  // A word is read one cycle after its address. The word written in the cycle
  // before is taken from the write port, because the file still returns the
  // old word then, as it does for consecutive carriers with a spacing of 1.
  jcs_ram_rf #(
      .DEPTH(RESIDUES),
      .WIDTH(ENERGY_W)
  ) u_residue (
      .clk  (clk),
      .we   (store_we),
      .waddr(power_residue),
      .wdata(store_wdata),
      .re   (1'b1),
      .raddr(read_request),
      .rdata(store_rdata)
  );

  assign stored_value = residue_used[read_address] ? store_rdata : '0;
  assign residue_read = (forward_valid && (forward_address == read_address)) ? forward_data :
                                                                                 stored_value;
  assign store_we = power_valid && power_take && !(a_valid && a_rec.sos);
  assign store_wdata = residue_read + ENERGY_W'(power);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= store_we;
    end
  end

  always_ff @(posedge clk) begin
    forward_address <= power_residue;
    forward_data    <= store_wdata;
    read_address    <= read_request;
  end

  assign class_energy     = power_sp ? energy_sp[power_branch] : energy_other[power_branch];
  assign class_count      = power_sp ? count_sp[power_branch] : count_other[power_branch];
  assign class_sum        = class_energy + ENERGY_W'(power);
  assign class_count_next = class_count + 1'b1;

  always_ff @(posedge clk) begin
    if (a_valid && a_rec.sos) begin
      for (int b = 0; b < MAX_BRANCHES; b++) begin
        energy_sp[b]    <= '0;
        energy_other[b] <= '0;
        count_sp[b]     <= '0;
        count_other[b]  <= '0;
      end
    end else if (power_valid) begin
      if (power_sp) begin
        energy_sp[power_branch] <= class_sum;
        count_sp[power_branch]  <= class_count_next;
      end
      if (power_other) begin
        energy_other[power_branch] <= class_sum;
        count_other[power_branch]  <= class_count_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection after the flush
  // ---------------------------------------------------------------------------
  // In FREQ the pattern is chosen again from the energy per residue modulo
  // the spacing, shifted by the offset just found, so that the phase applies
  // to the carriers after the integer correction.
  typedef enum logic [2:0] {
    PICK_IDLE,
    PICK_WAIT,
    PICK_SCAN,
    PICK_LOAD,
    PICK_MOD,
    PICK_PATTERN
  } pick_e;

  pick_e                       pick_state;
  logic        [   CAND_W-1:0] pick_index;
  logic        [   CAND_W-1:0] best_index;
  logic        [  TOTAL_W-1:0] best_score;
  logic        [  TOTAL_W-1:0] second_score;
  logic        [          1:0] best_pattern;
  logic        [ ENERGY_W-1:0] best_energy;
  logic        [ ENERGY_W-1:0] second_energy;
  logic        [          2:0] phase_diff;
  logic        [          2:0] settle;
  logic signed [SPACING_W+1:0] offset_mod;
  logic        [SPACING_W-1:0] pattern_residue;
  logic        [          1:0] pattern_index;
  logic        [  SPACING_W:0] residue_step;

  logic        [SPACING_W-1:0] pattern_next;

  assign residue_step = (SPACING_W + 1)'(pattern_residue) + (SPACING_W + 1)'(sym.shift);
  assign pattern_next = (residue_step >= (SPACING_W + 1)'(sym.spacing)) ?
      SPACING_W'(residue_step - (SPACING_W + 1)'(sym.spacing)) : SPACING_W'(residue_step);

  // ---------------------------------------------------------------------------
  // Pattern energy reads
  // ---------------------------------------------------------------------------
  // The scan energies come from residue j * shift, taken modulo 32 as the
  // pattern flags take them. For j > 0 that residue is zero only with a zero
  // shift, which marks no pattern but 0.
  logic [SPACING_W-1:0] scan_residue;
  logic [ ENERGY_W-1:0] scan_energy;

  // Read one cycle ahead: the carrier's residue during the symbol, then the
  // next residue of the scan or of the pattern choice
  always_comb begin
    case (pick_state)
      PICK_IDLE:    read_request = settle[2] ? '0 : a_rec.residue;
      PICK_WAIT:    read_request = SPACING_W'(sym.shift);
      PICK_SCAN:    read_request = scan_residue + SPACING_W'(sym.shift);
      PICK_MOD:     read_request = SPACING_W'(offset_mod);
      PICK_PATTERN: read_request = pattern_next;
      default:      read_request = '0;
    endcase
  end

  assign scan_energy = ((pick_state == PICK_SCAN) && (scan_residue == '0)) ? '0 : residue_read;

  always_ff @(posedge clk) begin
    case (pick_state)
      PICK_WAIT: scan_residue <= SPACING_W'(sym.shift);
      PICK_SCAN: scan_residue <= scan_residue + SPACING_W'(sym.shift);
      default:   scan_residue <= '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_state <= PICK_IDLE;
      done       <= 1'b0;
      settle     <= '0;
    end else begin
      done   <= 1'b0;
      settle <= {settle[1:0], flushing && (flush_count == '0)};
      case (pick_state)
        PICK_IDLE: begin
          // The last flush entry reaches the scores three cycles later
          if (settle[2]) begin
            pick_state <= PICK_WAIT;
          end
        end
        PICK_WAIT: begin
          pick_state <= PICK_SCAN;
        end
        PICK_SCAN: begin
          if (pick_index == CAND_W'(CANDIDATES - 1)) begin
            if (run_freq) begin
              pick_state <= PICK_LOAD;
            end else begin
              pick_state <= PICK_IDLE;
              done       <= 1'b1;
            end
          end
        end
        PICK_LOAD: begin
          pick_state <= PICK_MOD;
        end
        PICK_MOD: begin
          if ((offset_mod >= 0) && (offset_mod < (SPACING_W + 2)'(sym.spacing))) begin
            pick_state <= PICK_PATTERN;
          end
        end
        default: begin
          if ((3'(pattern_index) == sym.period - 1'b1) || (pattern_index == 2'd3)) begin
            pick_state <= PICK_IDLE;
            done       <= 1'b1;
          end
        end
      endcase
    end
  end

  // Ties keep the lowest candidate, so the search is stable in silence.
  always_ff @(posedge clk) begin
    case (pick_state)
      PICK_WAIT: begin
        pick_index    <= CAND_W'(1);
        best_index    <= '0;
        best_score    <= score[0];
        second_score  <= '0;
        best_pattern  <= '0;
        best_energy   <= scan_energy;
        second_energy <= '0;
      end
      PICK_SCAN: begin
        pick_index <= pick_index + 1'b1;
        if (score[pick_index] > best_score) begin
          best_score   <= score[pick_index];
          best_index   <= pick_index;
          second_score <= best_score;
        end else if (score[pick_index] > second_score) begin
          second_score <= score[pick_index];
        end
        if ((pick_index < CAND_W'(sym.period)) && (pick_index < CAND_W'(4))) begin
          if (scan_energy > best_energy) begin
            best_energy   <= scan_energy;
            best_pattern  <= pick_index[1:0];
            second_energy <= best_energy;
          end else if (scan_energy > second_energy) begin
            second_energy <= scan_energy;
          end
        end
      end
      PICK_LOAD: begin
        offset_mod <= (SPACING_W + 2)'(ioff);
      end
      PICK_MOD: begin
        if (offset_mod < 0) begin
          offset_mod <= offset_mod + (SPACING_W + 2)'(sym.spacing);
        end else if (offset_mod >= (SPACING_W + 2)'(sym.spacing)) begin
          offset_mod <= offset_mod - (SPACING_W + 2)'(sym.spacing);
        end
        pattern_residue <= SPACING_W'(offset_mod);
        pattern_index   <= '0;
        best_pattern    <= '0;
        best_energy     <= '0;
        second_energy   <= '0;
      end
      PICK_PATTERN: begin
        pattern_index   <= pattern_index + 1'b1;
        pattern_residue <= pattern_next;
        if (residue_read > best_energy) begin
          best_energy   <= residue_read;
          best_pattern  <= pattern_index;
          second_energy <= best_energy;
        end else if (residue_read > second_energy) begin
          second_energy <= residue_read;
        end
      end
      default: begin
      end
    endcase
  end

  assign phase_diff = {1'b0, best_pattern} - {1'b0, sym.pattern};
  assign ioff       = IOFF_W'(best_index) - IOFF_W'(SPAN);
  assign phase      = phase_diff[2] ? 2'(phase_diff + sym.period) : phase_diff[1:0];

  // ---------------------------------------------------------------------------
  // Margins against the runner-up
  // ---------------------------------------------------------------------------
  // The offset needs best >= 9/8 of the second score and the pattern best >=
  // 5/4 of the second energy. A single candidate has no runner-up.
  always_ff @(posedge clk) begin
    ioff_sure  <= (best_score > second_score) &&
                  ((TOTAL_W + 4)'(best_score) << 3 >=
                   ((TOTAL_W + 4)'(second_score) << 3) + (TOTAL_W + 4)'(second_score));
    phase_sure <= (best_energy > second_energy) &&
                  ((ENERGY_W + 3)'(best_energy) << 2 >=
                   ((ENERGY_W + 3)'(second_energy) << 2) + (ENERGY_W + 3)'(second_energy));
  end

endmodule
