// =============================================================================
// jcs_acq.sv : acquisition correlator and window generator
// =============================================================================
module jcs_acq
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic           clk,
    input logic           rst_n,
          jcs_fs_if.dst   fs   [BRANCHES],
          jcs_cfg_if.unit cfg,
          jcs_ctl_if.unit ctl,
          jcs_acq_if.acq  acq,
          jcs_sync_if.src sync,
          jcs_win_if.src  win,
          jcs_stat_if.acq stat
);

  localparam int TIME_W = 24;
  localparam int WARM_W = 6;
  localparam int WARM = 32;  // Fs samples, longer than the down-converter's filter span

  typedef enum logic {
    ACQ_SEARCH = 1'b0,
    ACQ_RUN    = 1'b1
  } acq_state_e;

  // ---------------------------------------------------------------------------
  // Branch inputs
  // ---------------------------------------------------------------------------
  logic                       fs_valid        [BRANCHES];
  logic signed [   SMP_W-1:0] fs_i            [BRANCHES];
  logic signed [   SMP_W-1:0] fs_q            [BRANCHES];
  logic        [BRANCHES-1:0] fs_active;
  logic        [BRANCHES-1:0] fs_lost;
  logic        [BRANCHES-1:0] lost_hold;
  logic        [BRANCHES-1:0] in_use;
  logic        [BRANCHES-1:0] candidate;
  logic        [BRANCHES-1:0] warm;
  logic        [BRANCHES-1:0] joined;
  logic        [BRANCHES-1:0] tick_set;
  logic        [BRANCHES-1:0] lost_event;
  logic        [BRANCHES-1:0] kept;
  logic        [BRANCHES-1:0] member;
  logic        [BRANCHES-1:0] member_next;
  logic        [BRANCHES-1:0] timeline_set;
  logic        [BRANCHES-1:0] fs_valid_vector;
  logic                       dropout;
  logic                       firmware_flush;
  logic                       flush;

  assign firmware_flush = cfg.restart || !cfg.cfg.enable;
  assign flush          = firmware_flush || dropout;

  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fs_valid[b]  <= 1'b0;
        fs_active[b] <= 1'b0;
        fs_lost[b]   <= 1'b0;
      end else begin
        fs_valid[b]  <= fs[b].valid;
        fs_active[b] <= fs[b].active;
        fs_lost[b]   <= fs[b].lost;
      end
    end

    always_ff @(posedge clk) begin
      fs_i[b] <= fs[b].i;
      fs_q[b] <= fs[b].q;
    end

    // A lost branch stays out until a commit lands with it enabled
    always_ff @(posedge clk) begin
      if (!rst_n || cfg.restart) begin
        lost_hold[b] <= 1'b0;
      end else if (fs_lost[b]) begin
        lost_hold[b] <= 1'b1;
      end else if (cfg.land && cfg.cfg.branch_en[b]) begin
        lost_hold[b] <= 1'b0;
      end
    end

    // Warm-up of a branch that joins a running timeline
    logic [WARM_W-1:0] warm_count;

    always_ff @(posedge clk) begin
      if (!rst_n || flush || !candidate[b]) begin
        warm_count <= '0;
      end else if (fs_valid[b] && warm_count != WARM_W'(WARM)) begin
        warm_count <= warm_count + 1'b1;
      end
    end

    assign candidate[b] = cfg.cfg.branch_en[b] && fs_active[b] && !lost_hold[b] && !fs_lost[b];
    assign warm[b] = warm_count == WARM_W'(WARM);
    assign in_use[b] = candidate[b] && (joined[b] || warm[b] || joined == '0);
    assign lost_event[b] = fs_lost[b] && !lost_hold[b];
    assign kept[b] = cfg.cfg.branch_en[b] && !lost_hold[b] && !fs_lost[b];
    assign fs_valid_vector[b] = fs_valid[b];
  end

  // Running set. A branch leaves it when lost or disabled, not when its
  // strobes merely pause, and the run ends when the set empties.
  assign member_next  = (member | in_use) & kept;

  // While every branch in the set pauses, its repeated samples carry the
  // timeline, so the windows after a short pause keep their place
  assign timeline_set = (in_use != '0) ? in_use : (member & kept);
  assign tick_set     = timeline_set & fs_valid_vector;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      member  <= '0;
      dropout <= 1'b0;
    end else begin
      member  <= member_next;
      dropout <= (member != '0) && (member_next == '0);
    end
  end

  // A branch that becomes a candidate while no branch is in use starts the
  // timeline at once. Any later one waits for its warm-up.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      joined <= '0;
    end else begin
      joined <= in_use;
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected timeline and correlated branches
  // ---------------------------------------------------------------------------
  // Every branch in use is correlated, except those that jcs_loop has found
  // incoherent while another one is coherent.
  logic                tick;
  logic [  TIME_W-1:0] tick_time;
  logic [BRANCHES-1:0] good_use;
  logic [BRANCHES-1:0] correlated;
  logic [BRANCHES-1:0] lane_on;

  assign tick       = tick_set != '0;
  assign good_use   = in_use & ctl.branch_good[BRANCHES-1:0];
  assign correlated = (good_use != '0) ? good_use : in_use;
  assign lane_on    = tick_set & correlated;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tick_time <= '0;
    end else if (tick) begin
      tick_time <= tick_time + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator, metric and peak trackers
  // ---------------------------------------------------------------------------
  logic                       corr_sample;
  logic                       corr_busy;
  logic                       sum_valid;
  logic        [         3:0] sum_pair;
  logic                       sum_span;
  logic        [  TIME_W-1:0] sum_time;
  logic signed [        31:0] sum_re;
  logic signed [        31:0] sum_im;
  logic        [        31:0] sum_energy;
  logic signed [        31:0] sum1_re;
  logic signed [        31:0] sum1_im;
  logic                       met_valid;
  logic        [         3:0] met_pair;
  logic        [  TIME_W-1:0] met_time;
  logic        [METRIC_W-1:0] met_rho;
  logic signed [   ANG_W-1:0] met_angle;
  logic                       met_branch;
  logic                       ev_valid;
  logic        [         3:0] ev_pair;
  logic        [  TIME_W-1:0] ev_start;
  logic signed [   ANG_W-1:0] ev_angle;
  logic        [METRIC_W-1:0] ev_metric;
  logic                       ev_branch;
  logic                       pk_valid;
  logic        [         3:0] pk_pair;
  logic        [   BIN_W-1:0] pk_lead;
  logic        [   BIN_W-1:0] pk_trail;

  assign corr_sample = tick;

  // NCO correction in force for the angle bookkeeping of the trackers
  logic signed [NCO_W-1:0] nco_corr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_corr <= '0;
    end else begin
      nco_corr <= ctl.nco_corr;
    end
  end

  jcs_acq_corr #(
      .LANES (BRANCHES),
      .TIME_W(TIME_W)
  ) u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sample_valid(corr_sample),
      .sample_on   (lane_on),
      .sample_i    (fs_i),
      .sample_q    (fs_q),
      .sample_time (tick_time),
      .busy        (corr_busy),
      .sum_valid   (sum_valid),
      .sum_pair    (sum_pair),
      .sum_span    (sum_span),
      .sum_time    (sum_time),
      .sum_re      (sum_re),
      .sum_im      (sum_im),
      .sum_energy  (sum_energy),
      .sum1_re     (sum1_re),
      .sum1_im     (sum1_im)
  );

  jcs_acq_metric #(
      .LANES (BRANCHES),
      .TIME_W(TIME_W)
  ) u_metric (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .sum_valid (sum_valid),
      .sum_pair  (sum_pair),
      .sum_span  (sum_span),
      .sum_time  (sum_time),
      .sum_re    (sum_re),
      .sum_im    (sum_im),
      .sum_energy(sum_energy),
      .sum1_re   (sum1_re),
      .sum1_im   (sum1_im),
      .met_valid (met_valid),
      .met_pair  (met_pair),
      .met_time  (met_time),
      .met_rho   (met_rho),
      .met_angle (met_angle),
      .met_branch(met_branch)
  );

  jcs_acq_peak #(
      .TIME_W(TIME_W)
  ) u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .acq_cfg   (cfg.cfg.acq),
      .nco_corr  (nco_corr),
      .met_valid (met_valid),
      .met_pair  (met_pair),
      .met_time  (met_time),
      .met_rho   (met_rho),
      .met_angle (met_angle),
      .met_branch(met_branch),
      .ev_valid  (ev_valid),
      .ev_pair   (ev_pair),
      .ev_start  (ev_start),
      .ev_angle  (ev_angle),
      .ev_metric (ev_metric),
      .ev_branch (ev_branch),
      .pk_valid  (pk_valid),
      .pk_pair   (pk_pair),
      .pk_lead   (pk_lead),
      .pk_trail  (pk_trail)
  );

  // ---------------------------------------------------------------------------
  // Confirmation and change
  // ---------------------------------------------------------------------------
  acq_state_e              state;
  logic        [      3:0] run_pair;
  logic                    reported_valid;
  logic        [      3:0] reported_pair;
  logic                    confirm_now;
  logic                    change_now;
  logic signed [NCO_W-1:0] ev_word;

  assign confirm_now = ev_valid && !acq.reacquire && (state == ACQ_SEARCH);
  assign change_now  = ev_valid && !acq.reacquire && (state == ACQ_RUN) && (ev_pair != run_pair)
                     && !(reported_valid && (ev_pair == reported_pair));
  assign ev_word = NCO_W'(ev_angle) >>> ev_pair[3:2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state          <= ACQ_SEARCH;
      run_pair       <= '0;
      reported_valid <= 1'b0;
      reported_pair  <= '0;
    end else if (acq.reacquire) begin
      state          <= ACQ_SEARCH;
      reported_valid <= 1'b0;
    end else if (confirm_now) begin
      state          <= ACQ_RUN;
      run_pair       <= ev_pair;
      reported_valid <= 1'b0;
    end else if (change_now) begin
      reported_valid <= 1'b1;
      reported_pair  <= ev_pair;
    end
  end

  assign acq.dropout = dropout;

  // Pulse extent of the running pair
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acq.pulse_valid <= 1'b0;
      acq.pulse_lead  <= '0;
      acq.pulse_trail <= '0;
    end else begin
      acq.pulse_valid <= pk_valid && (state == ACQ_RUN) && (pk_pair == run_pair) && !acq.reacquire;
      if (pk_valid && (pk_pair == run_pair)) begin
        acq.pulse_lead  <= pk_lead;
        acq.pulse_trail <= pk_trail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acq.confirmed   <= 1'b0;
      acq.change      <= 1'b0;
      acq.mode        <= MODE_1;
      acq.guard       <= GUARD_1_4;
      acq.frac_word   <= '0;
      acq.metric      <= '0;
      acq.peak_branch <= '0;
    end else begin
      acq.confirmed <= confirm_now;
      acq.change    <= change_now;
      if (confirm_now || change_now) begin
        acq.mode        <= mode_e'(ev_pair[3:2]);
        acq.guard       <= guard_e'(ev_pair[1:0]);
        acq.frac_word   <= ev_word;
        acq.metric      <= ev_metric;
        acq.peak_branch <= BRANCH_W'(ev_branch);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window generator
  // ---------------------------------------------------------------------------
  logic [  ACC_W-1:0] window_offset;
  logic               window_cut;
  logic [SPACING_W:0] pilot_spacing;
  logic [SPACING_W:0] pilot_step;
  logic [        2:0] pattern_period;

  // Pattern period P = spacing / shift of the bank the next window takes
  assign pilot_spacing = (SPACING_W + 1)'(cfg.pilot[cfg.cfg.bank].spacing);
  assign pilot_step    = (SPACING_W + 1)'(cfg.pilot[cfg.cfg.bank].shift);

  always_comb begin
    if (pilot_spacing == pilot_step << 2) begin
      pattern_period = 3'd4;
    end else if (pilot_spacing == (pilot_step << 1) + pilot_step) begin
      pattern_period = 3'd3;
    end else if (pilot_spacing == pilot_step << 1) begin
      pattern_period = 3'd2;
    end else begin
      pattern_period = 3'd1;
    end
  end

  jcs_acq_win #(
      .BRANCHES(BRANCHES),
      .TIME_W  (TIME_W)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (firmware_flush),
      .stop         (acq.reacquire),
      .drop         (dropout),
      .start        (confirm_now),
      .start_time   (ev_start),
      .start_mode   (mode_e'(ev_pair[3:2])),
      .start_guard  (guard_e'(ev_pair[1:0])),
      .tick         (tick),
      .tick_time    (tick_time),
      .tick_i       (fs_i),
      .tick_q       (fs_q),
      .in_use       (timeline_set),
      .lost         (fs_lost),
      .cmd_valid    (ctl.cmd_valid),
      .cmd_shift    (ctl.shift),
      .cmd_step     (ctl.step),
      .cmd_jump     (ctl.timing_jump),
      .generation   (cfg.cfg.generation),
      .bank         (cfg.cfg.bank),
      .period       (pattern_period),
      .win          (win),
      .sync         (sync),
      .window_offset(window_offset),
      .cut          (window_cut)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.mode           <= MODE_1;
      stat.guard          <= GUARD_1_4;
      stat.pair_valid     <= 1'b0;
      stat.window_offset  <= '0;
      stat.branch_active  <= '0;
      stat.ev_branch_lost <= '0;
      stat.ev_pair_change <= 1'b0;
      stat.ev_window      <= 1'b0;
      stat.ev_window_cut  <= 1'b0;
    end else begin
      stat.mode           <= mode_e'(run_pair[3:2]);
      stat.guard          <= guard_e'(run_pair[1:0]);
      stat.pair_valid     <= state == ACQ_RUN;
      stat.window_offset  <= window_offset;
      stat.branch_active  <= MAX_BRANCHES'(in_use);
      stat.ev_branch_lost <= MAX_BRANCHES'(lost_event);
      stat.ev_pair_change <= change_now;
      stat.ev_window      <= sync.boundary;
      stat.ev_window_cut  <= window_cut;
    end
  end

endmodule
