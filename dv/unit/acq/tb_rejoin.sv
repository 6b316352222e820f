// =============================================================================
// tb_rejoin.sv : two down-converters and jcs_acq, branch loss and rejoin
// =============================================================================
module tb_rejoin;
  import jcs_pkg::*;

  localparam int BRANCHES = 2;
  localparam int CADENCE = 6;
  localparam int MAX_SAMPLES = 1 << 19;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  jcs_fs_if fs[BRANCHES] ();
  jcs_cfg_if cfg ();
  jcs_ctl_if ctl ();
  jcs_acq_if acq ();
  jcs_sync_if sync ();
  jcs_win_if win ();
  jcs_stat_if stat ();

  logic [ADC_W-1:0] adc_data;
  logic             adc_valid [BRANCHES];

  for (genvar b = 0; b < BRANCHES; b++) begin : g_ddc
    jcs_ddc #(
        .BRANCH(b)
    ) u_ddc (
        .clk      (clk),
        .rst_n    (rst_n),
        .adc_data (adc_data),
        .adc_valid(adc_valid[b]),
        .cfg      (cfg),
        .ctl      (ctl),
        .sync     (sync),
        .fs       (fs[b])
    );
  end

  jcs_acq #(
      .BRANCHES(BRANCHES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fs   (fs),
      .cfg  (cfg),
      .ctl  (ctl),
      .acq  (acq),
      .sync (sync),
      .win  (win),
      .stat (stat)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string                    adc_file;
  string                    log_file = "rejoin.log";
  int                       mute_at = -1;
  int                       mute_count = 0;
  int                       disable_at = -1;
  int                       enable_at = -1;
  int                       log_fd;
  logic        [ADC_W-1:0]  samples          [MAX_SAMPLES];
  int                       sample_count;
  int                       strobe = -1;
  longint                   cycle = 0;

  // ---------------------------------------------------------------------------
  // Configuration and loop stand-in
  // ---------------------------------------------------------------------------
  jcs_cfg_t                 cfg_value;
  pilot_cfg_t [NUM_BANKS-1:0] pilot_value;
  logic                     land_pulse = 1'b0;

  assign cfg.cfg         = cfg_value;
  assign cfg.pilot       = pilot_value;
  assign cfg.land        = land_pulse;
  assign cfg.restart     = 1'b0;
  assign cfg.tbl_data    = '0;
  assign ctl.state       = ST_SEARCH;
  assign ctl.nco_corr    = '0;
  assign ctl.rate        = '0;
  assign ctl.cmd_valid   = 1'b0;
  assign ctl.shift       = '0;
  assign ctl.step        = '0;
  assign ctl.r           = '0;
  assign ctl.sp_phase    = '0;
  assign ctl.sp_phase_ok = 1'b0;
  assign ctl.timing_jump = 1'b0;
  assign ctl.branch_good = '1;
  assign acq.reacquire   = 1'b0;

  task automatic commit_enable(logic [MAX_BRANCHES-1:0] enables);
    @(negedge clk);
    cfg_value.branch_en  = enables;
    cfg_value.generation = cfg_value.generation + 1'b1;
    land_pulse           = 1'b1;
    @(negedge clk);
    land_pulse = 1'b0;
    $fdisplay(log_fd, "LAND %0d %0d", strobe, enables);
  endtask

  // ---------------------------------------------------------------------------
  // ADC strobes, shared data, branch 1 muted for a while
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'd20_000_000) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  initial begin
    void'($value$plusargs("adc=%s", adc_file));
    void'($value$plusargs("log=%s", log_file));
    void'($value$plusargs("mute_at=%d", mute_at));
    void'($value$plusargs("mute_count=%d", mute_count));
    void'($value$plusargs("disable_at=%d", disable_at));
    void'($value$plusargs("enable_at=%d", enable_at));
    for (int k = 0; k < MAX_SAMPLES; k++) begin
      samples[k] = '0;
    end
    $readmemh(adc_file, samples);
    if (!$value$plusargs("count=%d", sample_count) || sample_count > MAX_SAMPLES) begin
      $fatal(1, "missing or too large +count");
    end
    log_fd                  = $fopen(log_file, "w");

    cfg_value               = '0;
    cfg_value.enable        = 1'b1;
    cfg_value.branch_en     = 2'b11;
    cfg_value.if_word       = 32'h3000_0000;
    cfg_value.acq.threshold = 8'd128;
    cfg_value.acq.confirm   = 4'd3;
    cfg_value.acq.average   = 4'd1;
    cfg_value.loss_strobes  = 8'd4;
    cfg_value.generation    = 8'd1;
    pilot_value             = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      pilot_value[k].spacing = SPACING_W'(12);
      pilot_value[k].shift   = PSHIFT_W'(3);
    end
    adc_data     = '0;
    adc_valid[0] = 1'b0;
    adc_valid[1] = 1'b0;

    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    for (int k = 0; k < sample_count; k++) begin
      logic muted;
      if (k == disable_at) begin
        fork
          commit_enable(2'b01);
        join_none
      end
      if (k == enable_at) begin
        fork
          commit_enable(2'b11);
        join_none
      end
      @(negedge clk);
      muted        = (k >= mute_at) && (k < mute_at + mute_count);
      strobe       = k;
      adc_data     = samples[k];
      adc_valid[0] = 1'b1;
      adc_valid[1] = !muted;
      @(negedge clk);
      adc_valid[0] = 1'b0;
      adc_valid[1] = 1'b0;
      repeat (CADENCE - 2) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    $fdisplay(log_fd, "END %0d", sample_count);
    $fclose(log_fd);
    $display("TB DONE errors=0");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // Both branches take the same ADC data, so after the rejoin every sample of
  // branch 1 in a window must equal the sample of branch 0 at the same index.
  logic signed [SMP_W-1:0] held_i;
  logic signed [SMP_W-1:0] held_q;
  logic        [BIN_W-1:0] held_index;
  logic                    held;
  int                      compared;
  int                      mismatches;
  int                      skew;
  logic [MAX_BRANCHES-1:0] active_seen = '0;

  initial begin
    held       = 1'b0;
    compared   = 0;
    mismatches = 0;
    skew       = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq.confirmed) begin
        $fdisplay(log_fd, "CONFIRM %0d %0d %0d", strobe, int'(acq.mode), int'(acq.guard));
      end
      if (stat.ev_branch_lost != '0) begin
        $fdisplay(log_fd, "LOST %0d %0d", strobe, stat.ev_branch_lost);
      end
      if (stat.branch_active != active_seen) begin
        active_seen <= stat.branch_active;
        $fdisplay(log_fd, "ACTIVE %0d %0d", strobe, stat.branch_active);
      end
      if (win.abort != '0) begin
        $fdisplay(log_fd, "ABORT %0d %0d", strobe, win.abort);
      end
      if (fs[0].valid != fs[1].valid && cfg_value.branch_en == 2'b11 && stat.branch_active == 2'b11)
      begin
        skew <= skew + 1;
      end
      if (win.valid) begin
        if (win.first && win.branch == '0) begin
          compared   <= 0;
          mismatches <= 0;
          skew       <= 0;
        end
        if (win.first && (win.branch == '0 || !win.desc.branches[0])) begin
          $fdisplay(log_fd, "WIN %0d %0d %0d %0d", win.desc.symbol, strobe,
                    int'(win.desc.branches), int'(win.desc.disc.branch_set));
        end
        if (win.branch == '0) begin
          held       <= 1'b1;
          held_i     <= win.i;
          held_q     <= win.q;
          held_index <= win.index;
        end else if (held && held_index == win.index) begin
          held     <= 1'b0;
          compared <= compared + 1;
          if (win.i != held_i || win.q != held_q) begin
            mismatches <= mismatches + 1;
          end
        end
        if (win.last && win.branch == BRANCH_W'(BRANCHES - 1)) begin
          $fdisplay(log_fd, "CMP %0d %0d %0d %0d", win.desc.symbol, compared + 1,
                    mismatches + ((held && held_index == win.index
                                   && (win.i != held_i || win.q != held_q)) ? 1 : 0), skew);
          compared   <= 0;
          mismatches <= 0;
          skew       <= 0;
        end
      end
    end
  end

endmodule
