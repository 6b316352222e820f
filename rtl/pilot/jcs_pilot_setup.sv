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
    output sym_t                     sym
);

  localparam int REF_W = TERR_W + 2;  // (Ng/2 + r) in 1/4096 sample
  localparam int PROD_W = REF_W + SPACING_W + 1;

  function automatic logic [1:0] mod_period(logic [SYM_W:0] value, logic [2:0] period);
    logic [SYM_W+1:0] wide;
    logic [      4:0] digits;
    logic [      3:0] fold;
    logic [      2:0] reduced;
    wide = (SYM_W + 2)'(value);
    case (period)
      3'd1:    return 2'd0;
      3'd2:    return {1'b0, value[0]};
      3'd3: begin
        // 4 = 1 mod 3, so base-4 digits add up to the same residue
        digits = '0;
        for (int pair = 0; pair < (SYM_W + 2) / 2; pair++) begin
          digits = digits + 5'(wide[2*pair+:2]);
        end
        fold  = 4'(digits[4:2]) + 4'(digits[1:0]);
        reduced = 3'(fold[3:2]) + 3'(fold[1:0]);
        return (reduced >= 3'd3) ? 2'(reduced - 3'd3) : reduced[1:0];
      end
      default: return value[1:0];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Latch at the first carrier
  // ---------------------------------------------------------------------------
  desc_t                    held_desc;
  pilot_cfg_t               held_pilot;
  sync_state_e              held_state;
  logic        [       1:0] held_phase;
  logic                     held_phase_ok;
  logic signed [TERR_W-1:0] held_r;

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
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  logic        [         2:0] period;
  logic        [         1:0] pattern_mod;
  logic        [         1:0] symbol_mod;
  logic signed [   REF_W-1:0] reference;
  logic        [  RAMP_W-1:0] ramp_step;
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

  always_ff @(posedge clk) begin
    period <= period_next;
    pattern_mod <= mod_period(
        (SYM_W + 1)'(held_desc.symbol) + (SYM_W + 1)'(held_phase), period_next
    );
    symbol_mod <= mod_period((SYM_W + 1)'(held_desc.symbol), period_next);
    reference <= REF_W'(guard_term) + REF_W'(held_r);
    ramp_step <= (guard_term - held_desc.acc) << (2 - int'(held_desc.mode));
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------
  logic        [SPACING_W-1:0] sp_residue;
  logic signed [   PROD_W-1:0] reference_prod;
  logic        [   RAMP_W-1:0] ramp_part_a;
  logic        [   RAMP_W-1:0] ramp_part_b;

  always_ff @(posedge clk) begin
    sp_residue     <= SPACING_W'(held_pilot.shift) * SPACING_W'(pattern_mod);
    reference_prod <= PROD_W'(reference) * $signed({1'b0, held_pilot.spacing});
    ramp_part_a    <= (ramp_step << 1) - (ramp_step << 6);
    ramp_part_b    <= (ramp_step << 7) + (ramp_step << 9);
  end

  // ---------------------------------------------------------------------------
  // Stage 3
  // ---------------------------------------------------------------------------
  // The ramp starts at carrier 0, which sits -702 * 2^mode carriers from DC.
  logic        [ ANG_W-1:0] theta_r;
  logic        [RAMP_W-1:0] ramp_start;
  logic signed [PROD_W-1:0] reference_round;

  assign reference_round = reference_prod + (PROD_W'(1) <<< (4 + int'(held_desc.mode)));

  always_ff @(posedge clk) begin
    theta_r    <= ANG_W'(reference_round >>> (5 + int'(held_desc.mode)));
    ramp_start <= (ramp_part_a - ramp_part_b) << held_desc.mode;
  end

  // ---------------------------------------------------------------------------
  // Parameter record
  // ---------------------------------------------------------------------------
  always_comb begin
    sym             = '0;
    sym.desc        = held_desc;
    sym.state       = held_state;
    sym.sp_phase_ok = held_phase_ok;
    sym.spacing     = held_pilot.spacing;
    sym.shift       = held_pilot.shift;
    sym.period      = period;
    sym.sp_residue  = sp_residue;
    sym.symbol_mod  = symbol_mod;
    sym.poly        = held_pilot.poly;
    sym.seeds       = held_pilot.seeds[held_desc.mode];
    sym.seg_len     = CAR_W'(108) << held_desc.mode;
    sym.theta_r     = theta_r;
    sym.ramp_step   = ramp_step;
    sym.ramp_start  = ramp_start;
  end

endmodule
