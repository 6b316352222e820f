// =============================================================================
// jcs_pilot_pos.sv : pilot positions, signs and rotator phase per carrier
// =============================================================================
module jcs_pilot_pos
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  sym_t                       sym,
    input  logic                       in_valid,
    input  logic                       in_sos,
    input  logic                       in_eos,
    input  logic        [BRANCH_W-1:0] in_branch,
    input  logic        [   CAR_W-1:0] in_index,
    input  logic signed [   FFT_W-1:0] in_i,
    input  logic signed [   FFT_W-1:0] in_q,
    input  logic        [   EXP_W-1:0] in_exponent,
    input  logic                       head_valid,
    input  logic        [   CAR_W-1:0] head,
    output logic                       pop,
    output logic                       out_valid,
    output car_rec_t                   out_rec,
    output logic        [     Z_W-1:0] out_theta,
    output logic        [     Z_W-1:0] out_cp_theta
);

  logic [   CAR_W-1:0] prev_index;
  logic [BRANCH_W-1:0] lead_branch;
  logic                first;

  assign first = in_sos || (in_index != prev_index);

  // ---------------------------------------------------------------------------
  // Counters of the current carrier index
  // ---------------------------------------------------------------------------
  logic [SPACING_W-1:0] residue;
  logic [    CAR_W-1:0] seg_pos;
  logic [          3:0] segment;
  logic [   LFSR_W-1:0] lfsr;
  logic [    ORD_W-1:0] cp_count;
  logic [   RAMP_W-1:0] phase;
  logic [   RAMP_W-1:0] cp_phase;

  logic [SPACING_W-1:0] residue_next;
  logic [    CAR_W-1:0] seg_pos_next;
  logic [          3:0] segment_next;
  logic [   LFSR_W-1:0] lfsr_next;
  logic [   RAMP_W-1:0] phase_next;
  logic [   RAMP_W-1:0] cp_phase_next;

  always_comb begin
    if (in_sos) begin
      residue_next = '0;
      seg_pos_next = '0;
      segment_next = '0;
      lfsr_next    = sym.seeds[0];
      phase_next   = sym.ramp_start;
      cp_phase_next = sym.cp_start;
    end else begin
      residue_next = (residue == sym.spacing - 1'b1) ? '0 : residue + 1'b1;
      phase_next = phase + sym.ramp_step;
      cp_phase_next = cp_phase + sym.cp_step;
      if ((seg_pos == sym.seg_len - 1'b1) && (segment != 4'(NUM_SEGMENTS - 1))) begin
        seg_pos_next = '0;
        segment_next = segment + 1'b1;
        lfsr_next    = sym.seeds[segment+1'b1];
      end else begin
        seg_pos_next = seg_pos + 1'b1;
        segment_next = segment;
        lfsr_next    = {^(lfsr & sym.poly), lfsr[LFSR_W-1:1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flags of the new index
  // ---------------------------------------------------------------------------
  logic                 is_cp;
  logic [          2:0] pattern_next;
  logic [SPACING_W-1:0] shift_x1;
  logic [SPACING_W-1:0] shift_x2;
  logic [SPACING_W-1:0] shift_x3;

  assign shift_x1 = SPACING_W'(sym.shift);
  assign shift_x2 = shift_x1 << 1;
  assign shift_x3 = shift_x2 + shift_x1;
  assign is_cp    = head_valid && (head == in_index);
  assign pop      = in_valid && first && head_valid && (head <= in_index);

  always_comb begin
    if (residue_next == '0) begin
      pattern_next = 3'd0;
    end else if ((residue_next == shift_x1) && (sym.period > 3'd1)) begin
      pattern_next = 3'd1;
    end else if ((residue_next == shift_x2) && (sym.period > 3'd2)) begin
      pattern_next = 3'd2;
    end else if ((residue_next == shift_x3) && (sym.period > 3'd3)) begin
      pattern_next = 3'd3;
    end else begin
      pattern_next = 3'd4;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_sos) begin
      lead_branch <= in_branch;
    end
    if (in_valid && first) begin
      prev_index      <= in_index;
      residue         <= residue_next;
      seg_pos         <= seg_pos_next;
      segment         <= segment_next;
      lfsr            <= lfsr_next;
      phase           <= phase_next;
      cp_phase        <= cp_phase_next;
      cp_count        <= (in_sos ? '0 : cp_count) + ORD_W'(is_cp);
      out_rec.first   <= 1'b1;
      out_rec.sp      <= (residue_next == sym.sp_residue);
      out_rec.sp_sign <= lfsr_next[0];
      out_rec.cp      <= is_cp;
      out_rec.cp_ord  <= in_sos ? '0 : cp_count;
      out_rec.pattern <= pattern_next;
      out_rec.residue <= residue_next;
      out_theta       <= Z_W'((phase_next + RAMP_W'(2)) >> 2);
      out_cp_theta    <= Z_W'((cp_phase_next + RAMP_W'(2)) >> 2);
    end else begin
      out_rec.first <= 1'b0;
    end
    out_rec.sos      <= in_sos;
    out_rec.eos      <= in_eos;
    out_rec.branch   <= in_branch;
    out_rec.index    <= in_index;
    out_rec.i        <= in_i;
    out_rec.q        <= in_q;
    out_rec.exponent <= in_exponent;
    out_rec.lead     <= in_sos || (in_branch == lead_branch);
  end

endmodule
