// =============================================================================
// jcs_pilot_setup.sv : symbol parameters latched at the first carrier
// =============================================================================
module jcs_pilot_setup
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  desc_t                    desc,
    input  pilot_cfg_t               pilot,
    input  sync_state_e              state,
    input  logic        [       1:0] sp_phase,
    input  logic                     sp_phase_ok,
    input  logic signed [TERR_W-1:0] r,
    input  logic        [       7:0] coh_threshold,
    input  logic        [ ACC_W-1:0] drift,
    input  logic signed [TERR_W-1:0] look,
    output sym_t                     sym
);

  localparam int REF_W = TERR_W + 2;  // (Ng/2 + r - p) in 1/4096 sample
  localparam int PROD_W = REF_W + SPACING_W + 1;

  function automatic logic [1:0] mod_period(logic [2:0] value, logic [2:0] period);
    logic [2:0] reduced;
    reduced = value;
    if (reduced >= period) begin
      reduced = reduced - period;
    end
    if (reduced >= period) begin
      reduced = reduced - period;
    end
    return reduced[1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Latch at the first carrier
  // ---------------------------------------------------------------------------
  desc_t                                      held_desc;
  pilot_cfg_t                                 held_pilot;
  sync_state_e                                held_state;
  logic        [             1:0]             held_phase;
  logic                                       held_phase_ok;
  logic signed [      TERR_W-1:0]             held_r;
  logic        [             7:0]             held_coh;
  logic        [       ACC_W-1:0]             held_drift;
  logic        [NUM_SEGMENTS-1:0][LFSR_W-1:0] held_seeds;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_state    <= ST_SEARCH;
      held_phase_ok <= 1'b0;
    end else if (start) begin
      held_state    <= state;
      held_phase_ok <= sp_phase_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      held_desc  <= desc;
      held_pilot <= pilot;
      held_phase <= sp_phase;
      held_r     <= r;
      held_coh   <= coh_threshold;
      held_drift <= drift;
      held_seeds <= pilot.seeds[desc.mode];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  logic        [         2:0] period;
  logic        [         1:0] pattern_mod;
  logic        [         1:0] window_mod;
  logic signed [   REF_W-1:0] reference;
  logic        [  RAMP_W-1:0] ramp_step;
  logic        [  RAMP_W-1:0] cp_step;
  logic        [   ACC_W-1:0] rot_acc;
  logic        [   ACC_W-1:0] moved;
  logic        [   ACC_W-1:0] position;
  logic        [  RAMP_W-1:0] guard_term;
  logic        [PSHIFT_W+1:0] shift_x2;
  logic        [PSHIFT_W+1:0] shift_x3;
  logic        [         2:0] period_next;

  assign guard_term = RAMP_W'(1) << (20 + int'(held_desc.mode) - int'(held_desc.guard));
  assign shift_x2   = (PSHIFT_W + 2)'(held_pilot.shift) << 1;
  assign shift_x3   = shift_x2 + (PSHIFT_W + 2)'(held_pilot.shift);

  always_comb begin
    if ((PSHIFT_W + 2)'(held_pilot.spacing) == (PSHIFT_W + 2)'(held_pilot.shift)) begin
      period_next = 3'd1;
    end else if ((PSHIFT_W + 2)'(held_pilot.spacing) == shift_x2) begin
      period_next = 3'd2;
    end else if ((PSHIFT_W + 2)'(held_pilot.spacing) == shift_x3) begin
      period_next = 3'd3;
    end else begin
      period_next = 3'd4;
    end
  end

  // The rotator removes the intended offset Ng/2 + r. The continual-pilot
  // angles take Ng/2 - A(n) - W(n) instead, so the change between two symbols
  // has the window movement between them removed, including the drift W that
  // the phase steps in A(n) only cancel.
  assign position = held_desc.acc + held_drift;

  always_ff @(posedge clk) begin
    period      <= period_next;
    pattern_mod <= mod_period(3'(held_desc.pattern) + 3'(held_phase), period_next);
    window_mod  <= mod_period(3'(held_desc.pattern), period_next);
    reference   <= REF_W'(guard_term) + REF_W'(held_r);
    ramp_step   <= (guard_term + RAMP_W'(held_r)) << (2 - int'(held_desc.mode));
    cp_step     <= (guard_term - position) << (2 - int'(held_desc.mode));
    rot_acc     <= position + ACC_W'(held_r);
    moved       <= held_desc.acc + ACC_W'(held_r);
  end

  // ---------------------------------------------------------------------------
  // Look reference
  // ---------------------------------------------------------------------------
  // The look reference p arrives five cycles after the start, so the
  // reference angle settles eight cycles after it, well ahead of the second
  // scattered pilot that the slope unit first needs it for.
  logic signed [REF_W-1:0] reference_look;

  always_ff @(posedge clk) begin
    reference_look <= reference - REF_W'(look);
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------
  logic        [SPACING_W-1:0] sp_residue;
  logic signed [   PROD_W-1:0] reference_prod;
  logic        [   RAMP_W-1:0] ramp_part_a;
  logic        [   RAMP_W-1:0] ramp_part_b;
  logic        [   RAMP_W-1:0] cp_part_a;
  logic        [   RAMP_W-1:0] cp_part_b;

  always_ff @(posedge clk) begin
    sp_residue     <= SPACING_W'(held_pilot.shift) * SPACING_W'(pattern_mod);
    reference_prod <= PROD_W'(reference_look) * $signed({1'b0, held_pilot.spacing});
    ramp_part_a    <= (ramp_step << 1) - (ramp_step << 6);
    ramp_part_b    <= (ramp_step << 7) + (ramp_step << 9);
    cp_part_a      <= (cp_step << 1) - (cp_step << 6);
    cp_part_b      <= (cp_step << 7) + (cp_step << 9);
  end

  // ---------------------------------------------------------------------------
  // Stage 3
  // ---------------------------------------------------------------------------
  // The ramp starts at carrier 0, which sits -702 * 2^mode carriers from DC.
  logic        [ ANG_W-1:0] theta_r;
  logic        [RAMP_W-1:0] ramp_start;
  logic        [RAMP_W-1:0] cp_start;
  logic signed [PROD_W-1:0] reference_round;

  assign reference_round = reference_prod + (PROD_W'(1) <<< (4 + int'(held_desc.mode)));

  always_ff @(posedge clk) begin
    theta_r    <= ANG_W'(reference_round >>> (5 + int'(held_desc.mode)));
    ramp_start <= (ramp_part_a - ramp_part_b) << held_desc.mode;
    cp_start   <= (cp_part_a - cp_part_b) << held_desc.mode;
  end

  // ---------------------------------------------------------------------------
  // Parameter record
  // ---------------------------------------------------------------------------
  always_comb begin
    sym               = '0;
    sym.desc          = held_desc;
    sym.state         = held_state;
    sym.sp_phase_ok   = held_phase_ok;
    sym.spacing       = held_pilot.spacing;
    sym.shift         = held_pilot.shift;
    sym.period        = period;
    sym.sp_residue    = sp_residue;
    sym.pattern       = window_mod;
    sym.poly          = held_pilot.poly;
    sym.seeds         = held_seeds;
    sym.seg_len       = CAR_W'(108) << held_desc.mode;
    sym.theta_r       = theta_r;
    sym.ramp_step     = ramp_step;
    sym.ramp_start    = ramp_start;
    sym.cp_step       = cp_step;
    sym.cp_start      = cp_start;
    sym.rot_acc       = rot_acc;
    sym.moved         = moved;
    sym.coh_threshold = held_coh;
  end

endmodule
