// =============================================================================
// jcs_eq.sv : channel estimation, equalizer and output stream
// =============================================================================
module jcs_eq
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
           jcs_cfg_if.unit               cfg,
           jcs_ctl_if.unit               ctl,
           jcs_car_if.dst                rot,
           jcs_cplx_if.src               grid,
           jcs_stat_if.eq                stat,
    output logic           [TDATA_W-1:0] m_axis_tdata,
    output logic           [TUSER_W-1:0] m_axis_tuser,
    output logic                         m_axis_tlast,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready
);

  localparam int STORE_W = 38;
  localparam int HEXP_W = 6;
  localparam int HM_W = 16;
  localparam int PITCH_RECIP_W = 17;
  localparam int COUNT_W = 3;
  localparam int TURN_W = 32;
  localparam int WM_W = 16;
  localparam int WX_W = 10;

  // round(2^16 / pitch), the interpolation step per carrier
  function automatic logic [PITCH_RECIP_W-1:0] pitch_reciprocal(logic [PSHIFT_W-1:0] pitch);
    case (pitch)
      4'd1:    return 17'd65536;
      4'd2:    return 17'd32768;
      4'd3:    return 17'd21845;
      4'd4:    return 17'd16384;
      4'd5:    return 17'd13107;
      4'd6:    return 17'd10923;
      4'd7:    return 17'd9362;
      4'd8:    return 17'd8192;
      4'd9:    return 17'd7282;
      4'd10:   return 17'd6554;
      4'd11:   return 17'd5958;
      4'd12:   return 17'd5461;
      4'd13:   return 17'd5041;
      4'd14:   return 17'd4681;
      4'd15:   return 17'd4369;
      default: return 17'd0;
    endcase
  endfunction

  // Symbols between two observations of one grid carrier
  function automatic logic [COUNT_W-1:0] pattern_period(logic [SPACING_W-1:0] spacing,
                                                        logic [PSHIFT_W-1:0] pitch);
    logic [SPACING_W+1:0] step;
    step = (SPACING_W + 2)'(pitch);
    if ((SPACING_W + 2)'(spacing) == step) begin
      return 3'd1;
    end
    if ((SPACING_W + 2)'(spacing) == step + step) begin
      return 3'd2;
    end
    if ((SPACING_W + 2)'(spacing) == step + step + step) begin
      return 3'd3;
    end
    return 3'd4;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                           in_valid;
  logic                           in_sos;
  logic                           in_eos;
  logic        [    BRANCH_W-1:0] in_branch;
  logic        [       CAR_W-1:0] in_index;
  logic signed [       FFT_W-1:0] in_i;
  logic signed [       FFT_W-1:0] in_q;
  logic        [       EXP_W-1:0] in_exponent;
  logic        [       SYM_W-1:0] in_symbol;
  mode_e                          in_mode;
  logic signed [     SHIFT_W-1:0] in_shift;
  logic        [      BANK_W-1:0] in_bank;
  logic        [MAX_BRANCHES-1:0] in_branches;
  disc_t                          in_disc;
  logic        [       ACC_W-1:0] in_reference;
  logic        [       GEN_W-1:0] in_generation;
  logic                           in_sp;
  logic                           in_sp_sign;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= rot.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_sos        <= rot.sos;
    in_eos        <= rot.eos;
    in_branch     <= (BRANCHES > 1) ? rot.branch : '0;
    in_index      <= rot.index;
    in_i          <= rot.i;
    in_q          <= rot.q;
    in_exponent   <= rot.exponent;
    in_symbol     <= rot.desc.symbol;
    in_mode       <= rot.desc.mode;
    in_shift      <= rot.desc.shift;
    in_bank       <= rot.desc.bank;
    in_branches   <= rot.desc.branches;
    in_disc       <= rot.desc.disc;
    in_reference  <= rot.desc.acc;
    in_generation <= rot.desc.generation;
    in_sp         <= rot.sp;
    in_sp_sign    <= rot.sp_sign;
  end

  // ---------------------------------------------------------------------------
  // Pass acceptance and the symbol's fate
  // ---------------------------------------------------------------------------
  logic  [   SPACING_W-1:0]              pilot_spacing;
  logic  [    PSHIFT_W-1:0]              pilot_shift;
  logic  [     BOOST_W-1:0]              pilot_boost;
  logic                                  accept;
  logic                                  beat;
  logic                                  in_pass;
  logic                                  tracking;
  logic                                  locked;
  logic                                  grid_same;
  logic  [     COUNT_W-1:0]              period;
  logic  [MAX_BRANCHES-1:0]              ready_branches;
  logic  [MAX_BRANCHES-1:0]              usable_branches;
  logic  [MAX_BRANCHES-1:0]              good_branches;
  logic  [MAX_BRANCHES-1:0]              coherent_branches;
  logic  [MAX_BRANCHES-1:0]              stale_branches;
  logic  [    BRANCHES-1:0]              measured;
  logic  [    BRANCHES-1:0]              measure_next;
  logic  [    BRANCHES-1:0]              noise_clear;
  logic  [    BRANCHES-1:0]              pass_measure;
  logic  [MAX_BRANCHES-1:0]              combine_branches;
  logic  [    BRANCH_W-1:0]              primary;
  logic  [MAX_BRANCHES-1:0]              present;
  logic  [    BRANCHES-1:0][COUNT_W-1:0] warm;
  logic  [    BRANCHES-1:0][COUNT_W-1:0] warm_next;
  logic  [    BRANCHES-1:0]              seen;
  logic  [    BRANCHES-1:0]              seen_now;
  logic  [     COUNT_W-1:0]              timing_left;
  logic                                  pass_write;
  logic                                  branch_missing;
  logic                                  buffer_empty;
  logic                                  write_pass;
  logic                                  disc;
  logic                                  pending_disc;
  logic  [MAX_BRANCHES-1:0]              last_use;
  logic                                  grid_known;
  logic  [    PSHIFT_W-1:0]              last_pitch;
  mode_e                                 last_mode;
  logic                                  grid_busy;
  logic                                  jump_valid;
  logic  [       SYM_W-1:0]              jump_symbol;
  logic  [       SYM_W-1:0]              jump_distance;
  logic                                  jump_near;
  logic                                  freq_pass;
  logic  [       NCO_W-1:0]              freq_nco;
  logic                                  nco_moved;
  logic                                  landing;
  logic  [     COUNT_W-1:0]              landing_left;
  logic                                  landing_replace;

  assign pilot_spacing     = cfg.pilot[in_bank].spacing;
  assign pilot_shift       = cfg.pilot[in_bank].shift;
  assign pilot_boost       = cfg.pilot[in_bank].boost;
  assign accept            = in_valid && in_sos && !in_pass && !cfg.restart;
  assign beat              = in_valid && (in_pass || accept) && !cfg.restart;
  assign tracking          = (ctl.state == ST_TRACK) || (ctl.state == ST_LOCKED);
  assign locked            = (ctl.state == ST_LOCKED);
  assign grid_same         = grid_known && (pilot_shift == last_pitch) && (in_mode == last_mode);
  assign period            = pattern_period(pilot_spacing, pilot_shift);
  assign present           = in_branches & MAX_BRANCHES'((1 << BRANCHES) - 1);

  // A branch that the previous record found incoherent, beside a coherent
  // one with a valid store, counts its warm-up again from this pass. Its
  // older entries were written while it carried noise, and they must not be
  // combined once it turns coherent.
  assign coherent_branches = ready_branches & ctl.branch_good;

  always_comb begin
    stale_branches = '0;
    for (int b = 0; b < BRANCHES; b++) begin
      stale_branches[b] = (coherent_branches != '0) && !ctl.branch_good[b];
    end
  end

  // A branch joins the combination once every grid carrier has been observed
  // and its noise power has been measured
  always_comb begin
    ready_branches  = '0;
    usable_branches = '0;
    for (int b = 0; b < BRANCHES; b++) begin
      ready_branches[b]  = tracking && grid_same && present[b] && (warm[b] >= period);
      usable_branches[b] = ready_branches[b] && measured[b] && !stale_branches[b];
    end
  end

  always_comb begin
    for (int b = 0; b < BRANCHES; b++) begin
      if (present[b] && tracking) begin
        if (grid_same && !stale_branches[b]) begin
          warm_next[b] = (warm[b] == '1) ? warm[b] : warm[b] + 1'b1;
        end else begin
          warm_next[b] = COUNT_W'(1);
        end
      end else begin
        warm_next[b] = '0;
      end
    end
  end

  // Landing window of an integer carrier correction, the first pass in TRACK
  // or LOCKED after a pass in FREQ with ctl.nco_corr moved in between. It was
  // collected at the old NCO word, so its pilots sit whole carriers off.
  assign landing         = tracking && freq_pass && nco_moved;
  assign landing_replace = (landing_left == COUNT_W'(1));

  // A pass in LOCKED measures the noise of a branch whose store is valid and
  // whose warm-up goes on. Before LOCKED the loops still move the window and
  // the carrier, which the residual would take for noise for many passes, so
  // the estimate is dropped outside LOCKED and whenever the warm-up restarts.
  // The pass whose pilots replace those of a landing window measures nothing.
  always_comb begin
    for (int b = 0; b < BRANCHES; b++) begin
      measure_next[b] = locked && ready_branches[b] && (warm_next[b] > COUNT_W'(1))
                     && !landing_replace;
      noise_clear[b] = accept && (!locked || (warm_next[b] <= COUNT_W'(1)));
    end
    if (beat && in_eos && !accept) begin
      for (int b = 0; b < BRANCHES; b++) begin
        if (!seen_now[b]) begin
          noise_clear[b] = 1'b1;
        end
      end
    end
  end

  // Combination set
  // A branch marked incoherent by jcs_loop is left out, because a noise-only
  // branch whose ADC still strobes has a pilot estimate of the order of the
  // good branch's and would take a share of the sum. With no coherent branch
  // usable, every usable branch is combined.
  assign good_branches    = usable_branches & ctl.branch_good;
  assign combine_branches = (good_branches != '0) ? good_branches : usable_branches;
  assign primary          = (BRANCHES > 1) ? ctl.primary : '0;

  // Loop verdicts on records already past the window generator
  // The record of a window reaches jcs_loop after that window's packet has
  // started, so a jump it shows flags the next P - 1 windows only.
  always_ff @(posedge clk) begin
    if (ctl.error_done && ctl.error_jump) begin
      jump_symbol <= ctl.error_symbol;
    end
    jump_distance <= rot.desc.symbol - jump_symbol;
  end

  assign jump_near = jump_valid && (jump_distance != '0) && (jump_distance < SYM_W'(period));

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      jump_valid <= 1'b0;
    end else if (ctl.error_done && ctl.error_jump) begin
      jump_valid <= 1'b1;
    end else if (accept && !jump_near) begin
      jump_valid <= 1'b0;
    end
  end

  assign write_pass = locked && (usable_branches != '0) && buffer_empty;
  assign disc = pending_disc || (|in_disc) || (combine_branches != last_use) || (timing_left != '0)
             || jump_near;

  // Branches whose beats the pass has carried so far
  always_comb begin
    seen_now = accept ? '0 : seen;
    if (beat) begin
      seen_now[in_branch] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      in_pass      <= 1'b0;
      warm         <= '0;
      seen         <= '0;
      grid_known   <= 1'b0;
      pending_disc <= 1'b1;
      last_use     <= '0;
      timing_left  <= '0;
      pass_write   <= 1'b0;
      freq_pass    <= 1'b0;
      freq_nco     <= '0;
      nco_moved    <= 1'b0;
      landing_left <= '0;
    end else begin
      seen      <= seen_now;
      nco_moved <= (ctl.nco_corr != freq_nco);
      if (accept && (ctl.state == ST_FREQ)) begin
        freq_nco <= ctl.nco_corr;
      end
      if (accept) begin
        pass_write <= write_pass;
        freq_pass  <= (ctl.state == ST_FREQ);
        if (landing) begin
          landing_left <= period;
        end else if (landing_left != '0) begin
          landing_left <= landing_left - 1'b1;
        end
        in_pass    <= !in_eos;
        warm       <= warm_next;
        grid_known <= tracking;
        if (write_pass) begin
          pending_disc <= 1'b0;
          last_use     <= combine_branches;
        end else begin
          pending_disc <= 1'b1;
        end
        if (in_disc.timing) begin
          timing_left <= period - 1'b1;
        end else if (timing_left != '0) begin
          timing_left <= timing_left - 1'b1;
        end
      end else if (beat && in_eos) begin
        in_pass <= 1'b0;
      end

      // A branch that brought no carriers has lost its store
      if (beat && in_eos && !accept) begin
        for (int b = 0; b < BRANCHES; b++) begin
          if (!seen_now[b]) begin
            warm[b] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass parameters
  // ---------------------------------------------------------------------------
  logic [     PSHIFT_W-1:0]           pass_pitch;
  logic [PITCH_RECIP_W-1:0]           pass_pitch_recip;
  logic [        CAR_W-1:0]           pass_last_carrier;
  logic [      BOOST_W-1:0]           pass_boost;
  logic [ MAX_BRANCHES-1:0]           pass_use;
  logic [     BRANCH_W-1:0]           pass_primary;
  logic [        EXP_W-1:0]           pass_exponent;
  logic                               pass_grid;
  logic [             15:0]           pass_csi_scale;
  logic [ MAX_BRANCHES-1:0][WM_W-1:0] pass_weight;
  logic [ MAX_BRANCHES-1:0][WX_W-1:0] pass_weight_exponent;
  logic [     BRANCHES-1:0][WM_W-1:0] noise_weight;
  logic [     BRANCHES-1:0][WX_W-1:0] noise_weight_exponent;
  logic [              1:0]           pass_span;
  logic [      COUNT_W-1:0]           pass_period;
  logic [        GEN_W-1:0]           scale_generation;
  logic [             15:0]           scale_now;
  logic [             15:0]           scale_before;

  // CSI scale of the symbol's own generation, or of the one before it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_generation <= cfg.cfg.generation;
      scale_now        <= cfg.cfg.csi_scale;
      scale_before     <= cfg.cfg.csi_scale;
    end else if (cfg.cfg.generation != scale_generation) begin
      scale_generation <= cfg.cfg.generation;
      scale_now        <= cfg.cfg.csi_scale;
      scale_before     <= scale_now;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pass_pitch           <= pilot_shift;
      pass_pitch_recip     <= pitch_reciprocal(pilot_shift);
      pass_last_carrier    <= num_carriers(in_mode) - 1'b1;
      pass_boost           <= pilot_boost;
      pass_use             <= combine_branches;
      pass_primary         <= primary;
      pass_csi_scale       <= (in_generation == scale_generation) ? scale_now : scale_before;
      pass_span            <= ctl.profile_symbols;
      pass_measure         <= measure_next;
      pass_weight          <= '0;
      pass_weight_exponent <= '0;
      for (int b = 0; b < BRANCHES; b++) begin
        pass_weight[b]          <= noise_weight[b];
        pass_weight_exponent[b] <= noise_weight_exponent[b];
      end
      last_pitch <= pilot_shift;
      last_mode  <= in_mode;
    end
  end

  // Block exponent of the primary branch, from its own beats
  always_ff @(posedge clk) begin
    if (accept ? (in_branch == primary) : (beat && (in_branch == pass_primary))) begin
      pass_exponent <= in_exponent;
    end
  end

  // A profile of the newest k passes needs only k passes of the store
  logic span_ready;

  assign span_ready = (ctl.profile_symbols != '0) &&
      (warm_next[primary] >= COUNT_W'(ctl.profile_symbols));

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      pass_grid <= 1'b0;
    end else if (accept) begin
      pass_grid <= tracking && !grid_busy && ((warm_next[primary] >= period) || span_ready);
    end
  end

  // A branch in use that brought no beats flags the packet, which has not
  // started yet because it leaves only once the pass is written
  assign branch_missing = pass_write && beat && in_eos && !accept
                       && ((pass_use & ~MAX_BRANCHES'(seen_now)) != '0);

  // ---------------------------------------------------------------------------
  // Store rotation by the window movement since each branch's last pass
  // ---------------------------------------------------------------------------
  logic  [BRANCHES-1:0][ ACC_W-1:0] last_reference;
  logic  [BRANCHES-1:0][ ACC_W-1:0] movement;
  logic  [BRANCHES-1:0][ ACC_W-1:0] retreat;
  logic  [BRANCHES-1:0][TURN_W-1:0] start_high;
  logic  [BRANCHES-1:0][TURN_W-1:0] start_low;
  logic  [BRANCHES-1:0][TURN_W-1:0] step_high;
  logic  [BRANCHES-1:0][TURN_W-1:0] step_low;
  logic  [BRANCHES-1:0][TURN_W-1:0] turn_start;
  logic  [BRANCHES-1:0][TURN_W-1:0] turn_step;
  logic  [   ACC_W-1:0]             pass_reference;
  logic                             turn_load;
  logic                             turn_sum;
  mode_e                            pass_mode;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      last_reference <= '0;
      turn_load      <= 1'b0;
      turn_sum       <= 1'b0;
    end else begin
      turn_load <= accept;
      turn_sum  <= turn_load;
      if (beat && in_eos && !accept) begin
        for (int b = 0; b < BRANCHES; b++) begin
          if (seen_now[b]) begin
            last_reference[b] <= pass_reference;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pass_reference <= in_reference;
      pass_mode      <= in_mode;
      for (int b = 0; b < BRANCHES; b++) begin
        movement[b] <= in_reference - last_reference[b];
        retreat[b]  <= last_reference[b] - in_reference;
      end
    end
  end

  // Turn of carrier k = g * s is f(k) * D / N in 2^-32 turn, D in 1/4096
  // sample, f(0) = -702 * 2^mode. The products are split over two stages, and
  // turn_start is ready three cycles after accept, just when the first grid
  // entry of the pass reaches the rotator.
  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      logic [TURN_W-1:0] minus_d;
      logic [TURN_W-1:0] plus_d;
      minus_d = TURN_W'($signed(retreat[b]));
      plus_d  = TURN_W'($signed(movement[b]));
      if (turn_load) begin
        start_high[b] <= (minus_d << 18) + (minus_d << 16);
        start_low[b]  <= (minus_d << 15) - (minus_d << 10);
        step_high[b]  <= (pass_pitch[3] ? plus_d << 3 : '0) + (pass_pitch[2] ? plus_d << 2 : '0);
        step_low[b]   <= (pass_pitch[1] ? plus_d << 1 : '0) + (pass_pitch[0] ? plus_d : '0);
      end
      if (turn_sum) begin
        turn_start[b] <= start_high[b] + start_low[b];
        turn_step[b]  <= (step_high[b] + step_low[b]) << (4'd9 - 4'(pass_mode));
      end
    end
  end

  // Passband centre at delay -r, theta(k) = f(k) r / N in 2^-32 turn
  logic signed [TERR_W-1:0] pass_offset;
  logic signed [TERR_W-1:0] pass_offset_neg;
  logic        [TURN_W-1:0] centre_high;
  logic        [TURN_W-1:0] centre_low;
  logic        [TURN_W-1:0] centre_base;
  logic        [TURN_W-1:0] centre_rate;

  always_ff @(posedge clk) begin
    logic [TURN_W-1:0] minus_r;
    minus_r = TURN_W'(pass_offset_neg);
    if (accept) begin
      pass_offset     <= ctl.r;
      pass_offset_neg <= -ctl.r;
    end
    if (turn_load) begin
      centre_high <= (minus_r << 18) + (minus_r << 16);
      centre_low  <= (minus_r << 15) - (minus_r << 10);
      centre_rate <= TURN_W'(pass_offset) << (4'd9 - 4'(pass_mode));
    end
    if (turn_sum) begin
      centre_base <= centre_high + centre_low;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat into the channel estimator
  // ---------------------------------------------------------------------------
  // Each beat is held until the next one shows whether it closes its carrier.
  // The branch set of a pass is taken from the beats, not from desc.branches,
  // so a branch missing from a pass cannot stall the combiner.
  logic                       held_valid;
  logic                       held_sop;
  logic                       held_eop;
  logic        [BRANCH_W-1:0] held_branch;
  logic        [   CAR_W-1:0] held_index;
  logic signed [   FFT_W-1:0] held_i;
  logic signed [   FFT_W-1:0] held_q;
  logic        [   EXP_W-1:0] held_exponent;
  logic                       held_sp;
  logic                       held_sp_sign;
  logic                       release_beat;
  logic                       carrier_last;
  logic                       grid_start;
  logic                       grid_pending;
  logic                       noise_pending;
  logic                       pass_done;
  logic                       est_busy;

  assign release_beat = held_valid && (beat || held_eop);
  assign carrier_last = held_eop || (held_index != in_index);

  // The pass is done once its last store entry has been written back
  assign pass_done = noise_pending && !est_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      held_valid    <= 1'b0;
      grid_start    <= 1'b0;
      grid_pending  <= 1'b0;
      noise_pending <= 1'b0;
    end else begin
      if (release_beat && held_eop) begin
        noise_pending <= 1'b1;
      end else if (pass_done) begin
        noise_pending <= 1'b0;
      end
      if (beat) begin
        held_valid <= 1'b1;
      end else if (release_beat) begin
        held_valid <= 1'b0;
      end
      grid_start <= grid_pending && !est_busy;
      if (release_beat && held_eop && pass_grid && seen[pass_primary]) begin
        grid_pending <= 1'b1;
      end else if (grid_pending && !est_busy) begin
        grid_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      held_sop      <= accept;
      held_eop      <= in_eos;
      held_branch   <= in_branch;
      held_index    <= in_index;
      held_i        <= in_i;
      held_q        <= in_q;
      held_exponent <= in_exponent;
      held_sp       <= in_sp;
      held_sp_sign  <= in_sp_sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel estimate
  // ---------------------------------------------------------------------------
  logic        [  GRID_W-1:0] est_grid;
  logic                       store_rd;
  logic        [BRANCH_W-1:0] store_branch;
  logic        [  GRID_W-1:0] store_addr;
  logic                       store_ack;
  logic        [ STORE_W-1:0] store_data;
  logic                       chan_valid;
  logic                       chan_eop;
  logic                       chan_carrier_last;
  logic        [BRANCH_W-1:0] chan_branch;
  logic        [   CAR_W-1:0] chan_index;
  logic signed [   FFT_W-1:0] chan_y_i;
  logic signed [   FFT_W-1:0] chan_y_q;
  logic        [   EXP_W-1:0] chan_y_exponent;
  logic signed [    HM_W-1:0] chan_h_i;
  logic signed [    HM_W-1:0] chan_h_q;
  logic        [  HEXP_W-1:0] chan_h_exponent;
  logic                       pair_valid;
  logic        [BRANCH_W-1:0] pair_branch;
  logic signed [    HM_W-1:0] pair_new_i;
  logic signed [    HM_W-1:0] pair_new_q;
  logic        [  HEXP_W-1:0] pair_new_exponent;
  logic signed [    HM_W-1:0] pair_old_i;
  logic signed [    HM_W-1:0] pair_old_q;
  logic        [  HEXP_W-1:0] pair_old_exponent;

  jcs_eq_est #(
      .BRANCHES(BRANCHES)
  ) u_est (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (cfg.restart),
      .in_valid         (release_beat),
      .in_sop           (held_sop),
      .in_eop           (held_eop),
      .in_carrier_last  (carrier_last),
      .in_branch        (held_branch),
      .in_index         (held_index),
      .in_i             (held_i),
      .in_q             (held_q),
      .in_exponent      (held_exponent),
      .in_sp            (held_sp),
      .in_sp_sign       (held_sp_sign),
      .in_grid          (est_grid),
      .pitch            (pass_pitch),
      .pitch_recip      (pass_pitch_recip),
      .last_carrier     (pass_last_carrier),
      .turn_start       (turn_start),
      .turn_step        (turn_step),
      .centre_base      (centre_base),
      .centre_rate      (centre_rate),
      .grid_rd          (store_rd),
      .grid_branch      (store_branch),
      .grid_addr        (store_addr),
      .grid_ack         (store_ack),
      .grid_data        (store_data),
      .out_valid        (chan_valid),
      .out_eop          (chan_eop),
      .out_carrier_last (chan_carrier_last),
      .out_branch       (chan_branch),
      .out_index        (chan_index),
      .out_y_i          (chan_y_i),
      .out_y_q          (chan_y_q),
      .out_y_exponent   (chan_y_exponent),
      .out_h_i          (chan_h_i),
      .out_h_q          (chan_h_q),
      .out_h_exponent   (chan_h_exponent),
      .pair_valid       (pair_valid),
      .pair_branch      (pair_branch),
      .pair_new_i       (pair_new_i),
      .pair_new_q       (pair_new_q),
      .pair_new_exponent(pair_new_exponent),
      .pair_old_i       (pair_old_i),
      .pair_old_q       (pair_old_q),
      .pair_old_exponent(pair_old_exponent),
      .busy             (est_busy)
  );

  // ---------------------------------------------------------------------------
  // Noise power and weight per branch
  // ---------------------------------------------------------------------------
  logic noise_busy;

  jcs_eq_noise #(
      .BRANCHES(BRANCHES)
  ) u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (cfg.restart),
      .pass_start       (accept),
      .period           (pass_period),
      .clear            (noise_clear),
      .update           (pass_done),
      .update_branches  (pass_measure & seen),
      .pair_valid       (pair_valid),
      .pair_branch      (pair_branch),
      .pair_new_i       (pair_new_i),
      .pair_new_q       (pair_new_q),
      .pair_new_exponent(pair_new_exponent),
      .pair_old_i       (pair_old_i),
      .pair_old_q       (pair_old_q),
      .pair_old_exponent(pair_old_exponent),
      .weight_mantissa  (noise_weight),
      .weight_exponent  (noise_weight_exponent),
      .measured         (measured),
      .busy             (noise_busy)
  );

  // ---------------------------------------------------------------------------
  // Equalizer and combining
  // ---------------------------------------------------------------------------
  logic                    eq_valid;
  logic                    eq_eop;
  logic        [CAR_W-1:0] eq_index;
  logic signed [OUT_W-1:0] eq_i;
  logic signed [OUT_W-1:0] eq_q;
  logic        [CSI_W-1:0] eq_csi;
  logic                    comb_busy;

  jcs_eq_comb u_comb (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (cfg.restart),
      .use_branches   (pass_use),
      .boost          (pass_boost),
      .csi_scale      (pass_csi_scale),
      .weight_mantissa(pass_weight),
      .weight_exponent(pass_weight_exponent),
      .in_valid       (chan_valid),
      .in_eop         (chan_eop),
      .in_carrier_last(chan_carrier_last),
      .in_branch      (chan_branch),
      .in_index       (chan_index),
      .in_y_i         (chan_y_i),
      .in_y_q         (chan_y_q),
      .in_y_exponent  (chan_y_exponent),
      .in_h_i         (chan_h_i),
      .in_h_q         (chan_h_q),
      .in_h_exponent  (chan_h_exponent),
      .out_valid      (eq_valid),
      .out_eop        (eq_eop),
      .out_index      (eq_index),
      .out_i          (eq_i),
      .out_q          (eq_q),
      .out_csi        (eq_csi),
      .busy           (comb_busy)
  );

  // ---------------------------------------------------------------------------
  // Output buffer and stream
  // ---------------------------------------------------------------------------
  logic ev_symbol_out;
  logic ev_drop_flush;

  jcs_eq_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (cfg.restart),
      .begin_fill       (accept && write_pass),
      .fill_symbol      (in_symbol),
      .fill_shift       (in_shift),
      .fill_disc        (disc),
      .fill_disc_late   (branch_missing),
      .fill_last_carrier(num_carriers(in_mode) - 1'b1),
      .empty            (buffer_empty),
      .in_valid         (eq_valid),
      .in_eop           (eq_eop),
      .in_index         (eq_index),
      .in_i             (eq_i),
      .in_q             (eq_q),
      .in_csi           (eq_csi),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .ev_symbol_out    (ev_symbol_out),
      .ev_drop_flush    (ev_drop_flush)
  );

  // ---------------------------------------------------------------------------
  // Grid channel for the delay profile
  // ---------------------------------------------------------------------------
  logic [GRID_W-1:0] grid_last;
  logic [BRANCHES-1:0] pilot_found;
  logic [BRANCHES-1:0][1:0] residue_pass;
  logic [BRANCHES-1:0][1:0] residue_last;
  logic [BRANCHES-1:0][1:0] residue_before;

  // Grid residue mod P of the first pilot of each branch's newest passes.
  // The first pilot lies below one spacing, so its grid index is the residue.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      pilot_found    <= '0;
      residue_pass   <= '0;
      residue_last   <= '0;
      residue_before <= '0;
    end else begin
      if (accept) begin
        pilot_found <= '0;
      end else if (release_beat && held_sp && !pilot_found[held_branch]) begin
        pilot_found[held_branch]  <= 1'b1;
        residue_pass[held_branch] <= est_grid[1:0];
      end
      if (pass_done) begin
        for (int b = 0; b < BRANCHES; b++) begin
          if (seen[b]) begin
            residue_last[b]   <= residue_pass[b];
            residue_before[b] <= residue_last[b];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pass_period <= period;
    end
  end

  // Grid index of the final carrier, known when the last beat enters
  always_ff @(posedge clk) begin
    if (release_beat && held_eop) begin
      grid_last <= est_grid;
    end
  end

  jcs_eq_grid u_grid (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (cfg.restart),
      .start          (grid_start),
      .start_branch   (pass_primary),
      .start_last_grid(grid_last),
      .start_exponent (pass_exponent),
      .start_span     (pass_span),
      .start_period   (pass_period),
      .start_newest   (residue_last[pass_primary]),
      .start_previous (residue_before[pass_primary]),
      .busy           (grid_busy),
      .store_rd       (store_rd),
      .store_branch   (store_branch),
      .store_addr     (store_addr),
      .store_ack      (store_ack),
      .store_data     (store_data),
      .grid           (grid)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.ev_drop_unlocked <= 1'b0;
      stat.ev_drop_busy     <= 1'b0;
    end else begin
      stat.ev_drop_unlocked <= accept && !(locked && (usable_branches != '0));
      stat.ev_drop_busy     <= accept && locked && (usable_branches != '0) && !buffer_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.ev_symbol_out <= 1'b0;
      stat.ev_drop_flush <= 1'b0;
    end else begin
      stat.ev_symbol_out <= ev_symbol_out;
      stat.ev_drop_flush <= ev_drop_flush;
    end
  end

endmodule
