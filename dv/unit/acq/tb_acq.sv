// =============================================================================
// tb_acq.sv : unit testbench of jcs_acq fed from sample files
// =============================================================================
module tb_acq #(
    parameter int BRANCHES = 1
);
  import jcs_pkg::*;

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
  int spacing = 24;
  int jitter = 0;  // 1: Farrow cadence of 48 with repeats and skips
  int threshold = 128;
  int confirm = 3;
  int average = 1;
  int reacq_change = 0;
  int restart_at = -1;
  int reacquire_at = -1;
  int cmd_level = 0;  // 1: cmd_valid held up to sync.boundary, as jcs_loop does
  int nco_before = 0;
  int nco_after = 0;
  int nco_switch_at = -1;
  int reset_at = -1;
  int commit_at = -1;
  int lose_branch = -1;
  int lose_at = -1;
  int lose_all = 0;  // 1: every branch stops at lose_at
  int return_at = -1;  // lost branches disabled, enabled and strobing again
  int disable_at = -1;  // every branch disabled by a commit
  int lose_after = -1;  // loss this many cycles after the last strobe, not at lose_at
  int pause_at = -1;  // chosen branches inactive for pause_len samples, not lost
  int pause_len = 0;
  int symbol_preset = -1;
  int good_init = 3;
  int good_at = -1;
  int good_after = 3;
  int bank_spacing[NUM_BANKS];
  int bank_shift[NUM_BANKS];
  longint max_cycles = 64'd200_000_000;
  string sample_file[BRANCHES];
  string cmd_file = "";
  string log_file = "acq.log";
  int log_fd;
  int errors = 0;

  // Sample memory, one queue per branch
  int unsigned samples[BRANCHES][$];
  int fed = -1;  // index of the sample last fed
  int base = 0;  // sample index of time 0 after a reset or restart

  // Window commands: window number, shift, step, jump flag
  int cmd_window[$];
  int cmd_shift[$];
  int cmd_step[$];
  int cmd_jump[$];

  task automatic load_samples(int b, string name);
    int fd;
    int unsigned word;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
    while ($fscanf(
        fd, "%h", word
    ) == 1) begin
      samples[b].push_back(word);
    end
    $fclose(fd);
  endtask

  task automatic load_commands(string name);
    int fd;
    int k;
    int s;
    int p;
    int j;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
    while ($fscanf(
        fd, "%d %d %d %d", k, s, p, j
    ) == 4) begin
      cmd_window.push_back(k);
      cmd_shift.push_back(s);
      cmd_step.push_back(p);
      cmd_jump.push_back(j);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration and loop stand-in
  // ---------------------------------------------------------------------------
  jcs_cfg_t                       cfg_value;
  pilot_cfg_t  [   NUM_BANKS-1:0] pilot_value;
  logic                           restart_pulse = 1'b0;
  logic                           land_pulse = 1'b0;
  logic                           reacquire_pulse = 1'b0;
  logic                           cmd_pulse = 1'b0;
  logic signed [     SHIFT_W-1:0] cmd_shift_value = '0;
  logic signed [      STEP_W-1:0] cmd_step_value = '0;
  logic                           cmd_jump_value = 1'b0;
  logic        [MAX_BRANCHES-1:0] good_value = '1;
  logic signed [       NCO_W-1:0] nco_value = '0;

  assign cfg.cfg         = cfg_value;
  assign cfg.pilot       = pilot_value;
  assign cfg.land        = land_pulse;
  assign cfg.restart     = restart_pulse;
  assign cfg.tbl_data    = '0;
  assign ctl.state       = ST_SEARCH;
  assign ctl.nco_corr    = nco_value;
  assign ctl.rate        = '0;
  assign ctl.cmd_valid   = cmd_pulse;
  assign ctl.shift       = cmd_shift_value;
  assign ctl.step        = cmd_step_value;
  assign ctl.r           = '0;
  assign ctl.sp_phase    = '0;
  assign ctl.sp_phase_ok = 1'b0;
  assign ctl.timing_jump = cmd_jump_value;
  assign ctl.branch_good = good_value;
  assign acq.reacquire   = reacquire_pulse;

  // ---------------------------------------------------------------------------
  // Branch drivers
  // ---------------------------------------------------------------------------
  logic                    drv_valid [BRANCHES];
  logic signed [SMP_W-1:0] drv_i     [BRANCHES];
  logic signed [SMP_W-1:0] drv_q     [BRANCHES];
  logic                    drv_active[BRANCHES];
  logic                    drv_lost  [BRANCHES];

  for (genvar b = 0; b < BRANCHES; b++) begin : g_drive
    assign fs[b].valid  = drv_valid[b];
    assign fs[b].i      = drv_i[b];
    assign fs[b].q      = drv_q[b];
    assign fs[b].active = drv_active[b];
    assign fs[b].lost   = drv_lost[b];
  end

  longint cycle = 0;
  longint strobe_at       [int];
  int     lat_win         [BRANCHES];
  int     lat_bnd = -1;
  longint last_beat = 0;
  longint land_cycle = -8;
  longint last_abort = -8;

  function automatic string latencies();
    string text = "";
    for (int k = 0; k < 4; k++) begin
      text = {text, $sformatf(" %0d", strobe_at.exists(fed - k) ? cycle - strobe_at[fed-k] : -1)};
    end
    return text;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic feed(int s);
    for (int b = 0; b < BRANCHES; b++) begin
      logic chosen;
      logic dead;
      chosen       = (lose_branch == b) || (lose_all != 0);
      dead         = chosen && (lose_at >= 0) && (s >= lose_at) && (return_at < 0 || s < return_at);
      drv_valid[b] = !dead;
      drv_i[b]     = samples[b][s][31:16];
      drv_q[b]     = samples[b][s][15:0];
      drv_lost[b]  = chosen && (s == lose_at) && (lose_after < 0);
      if (dead) begin
        drv_active[b] = 1'b0;
      end else if (chosen && pause_at >= 0) begin
        drv_active[b] = !(s >= pause_at && s < pause_at + pause_len);
      end
    end
    if (s == nco_switch_at) begin
      nco_value = NCO_W'(nco_after);
      $fdisplay(log_fd, "NCO %0d %0d", s - base, nco_after);
    end
    if (s == good_at) begin
      good_value = MAX_BRANCHES'(good_after);
      $fdisplay(log_fd, "GOOD %0d %0d", s - base, good_after);
    end
    fed = s;
    strobe_at[s] = cycle;
    @(negedge clk);
    for (int b = 0; b < BRANCHES; b++) begin
      drv_valid[b] = 1'b0;
      drv_lost[b]  = 1'b0;
    end
    if (lose_after > 0 && s == lose_at - 1) begin
      fork
        begin
          wait_cycles(lose_after - 1);
          for (int b = 0; b < BRANCHES; b++) begin
            drv_lost[b] = (lose_branch == b) || (lose_all != 0);
          end
          @(negedge clk);
          for (int b = 0; b < BRANCHES; b++) begin
            drv_lost[b] = 1'b0;
          end
        end
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int count;
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("threshold=%d", threshold));
    void'($value$plusargs("confirm=%d", confirm));
    void'($value$plusargs("average=%d", average));
    void'($value$plusargs("reacquire_on_change=%d", reacq_change));
    void'($value$plusargs("restart_at=%d", restart_at));
    void'($value$plusargs("reacquire_at=%d", reacquire_at));
    void'($value$plusargs("cmd_level=%d", cmd_level));
    void'($value$plusargs("nco_before=%d", nco_before));
    void'($value$plusargs("nco_after=%d", nco_after));
    void'($value$plusargs("nco_switch_at=%d", nco_switch_at));
    nco_value = NCO_W'(nco_before);
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("commit_at=%d", commit_at));
    void'($value$plusargs("lose_branch=%d", lose_branch));
    void'($value$plusargs("lose_at=%d", lose_at));
    void'($value$plusargs("lose_all=%d", lose_all));
    void'($value$plusargs("return_at=%d", return_at));
    void'($value$plusargs("disable_at=%d", disable_at));
    void'($value$plusargs("lose_after=%d", lose_after));
    void'($value$plusargs("pause_at=%d", pause_at));
    void'($value$plusargs("pause_len=%d", pause_len));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("symbol_preset=%d", symbol_preset));
    void'($value$plusargs("good_init=%d", good_init));
    void'($value$plusargs("good_at=%d", good_at));
    void'($value$plusargs("good_after=%d", good_after));
    good_value  = MAX_BRANCHES'(good_init);
    pilot_value = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      bank_spacing[k] = 12;
      bank_shift[k]   = 3;
      void'($value$plusargs($sformatf("spacing%0d=%%d", k), bank_spacing[k]));
      void'($value$plusargs($sformatf("shift%0d=%%d", k), bank_shift[k]));
      pilot_value[k].spacing = SPACING_W'(bank_spacing[k]);
      pilot_value[k].shift   = PSHIFT_W'(bank_shift[k]);
    end
    void'($value$plusargs("log=%s", log_file));
    void'($value$plusargs("cmds=%s", cmd_file));
    for (int b = 0; b < BRANCHES; b++) begin
      string key;
      key = $sformatf("samples%0d=%%s", b);
      if (!$value$plusargs(key, sample_file[b])) begin
        $fatal(1, "missing +samples%0d", b);
      end
      load_samples(b, sample_file[b]);
    end
    if (cmd_file != "") begin
      load_commands(cmd_file);
    end
    log_fd                  = $fopen(log_file, "w");

    cfg_value               = '0;
    cfg_value.enable        = 1'b1;
    cfg_value.branch_en     = MAX_BRANCHES'((1 << BRANCHES) - 1);
    cfg_value.acq.threshold = 8'(threshold);
    cfg_value.acq.confirm   = 4'(confirm);
    cfg_value.acq.average   = 4'(average);
    cfg_value.loss_strobes  = 8'd4;
    cfg_value.generation    = 8'd1;
    cfg_value.bank          = 2'd0;
    for (int b = 0; b < BRANCHES; b++) begin
      drv_valid[b]  = 1'b0;
      drv_i[b]      = '0;
      drv_q[b]      = '0;
      drv_active[b] = 1'b1;
      drv_lost[b]   = 1'b0;
    end

    rst_n = 1'b0;
    wait_cycles(8);
    rst_n = 1'b1;

    count = samples[0].size();
    for (int s = 0; s < count; s++) begin
      int gap;
      if (s == reset_at) begin
        rst_n = 1'b0;
        wait_cycles(5);
        rst_n = 1'b1;
        base  = s;
        $fdisplay(log_fd, "RESET %0d", s);
        feed(s);
        gap = spacing - 1;
      end else if (s == restart_at) begin
        restart_pulse = 1'b1;
        @(negedge clk);
        restart_pulse = 1'b0;
        base = s;
        $fdisplay(log_fd, "RESTART %0d", s);
        feed(s);
        gap = spacing - 1;
      end else begin
        if (s == reacquire_at) begin
          reacquire_pulse = 1'b1;
          @(negedge clk);
          reacquire_pulse = 1'b0;
          $fdisplay(log_fd, "REACQUIRE %0d", s - base);
        end
        // Firmware brings the lost branches back with two commits
        if (s == return_at) begin
          cfg_value.generation = cfg_value.generation + 1'b1;
          cfg_value.branch_en  = '0;
          land_pulse           = 1'b1;
          @(negedge clk);
          land_pulse = 1'b0;
          wait_cycles(3);
          cfg_value.generation = cfg_value.generation + 1'b1;
          cfg_value.branch_en  = MAX_BRANCHES'((1 << BRANCHES) - 1);
          land_pulse           = 1'b1;
          @(negedge clk);
          land_pulse = 1'b0;
          for (int b = 0; b < BRANCHES; b++) begin
            drv_active[b] = 1'b1;
          end
          base = s;
          $fdisplay(log_fd, "RETURN %0d", s);
        end
        if (s == disable_at) begin
          cfg_value.generation = cfg_value.generation + 1'b1;
          cfg_value.branch_en  = '0;
          land_pulse           = 1'b1;
          @(negedge clk);
          land_pulse = 1'b0;
          $fdisplay(log_fd, "DISABLE %0d", s - base);
        end
        if (s == commit_at) begin
          cfg_value.generation = cfg_value.generation + 1'b1;
          cfg_value.bank       = 2'((cfg_value.bank + 1) % NUM_BANKS);
          land_pulse           = 1'b1;
          @(negedge clk);
          land_pulse = 1'b0;
          $fdisplay(log_fd, "COMMIT %0d %0d", s - base, cfg_value.generation);
        end
        feed(s);
        gap = spacing - 1;
      end
      if (jitter != 0) begin
        // Farrow cadence: mostly 48 cycles, a repeat gives 24 and a skip 72
        case ($urandom_range(
            0, 15
        ))
          0:       gap = 23;
          1:       gap = 71;
          default: gap = 47;
        endcase
      end
      wait_cycles(gap);
    end
    wait_cycles(200);
    $fdisplay(log_fd, "END %0d", count - base);
    $fclose(log_fd);
    $display("TB DONE errors=%0d", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Loop stand-in: reacquire on a change, window commands
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (acq.change && reacq_change != 0) begin
      fork
        begin
          wait_cycles(10);
          reacquire_pulse = 1'b1;
          @(negedge clk);
          reacquire_pulse = 1'b0;
        end
      join_none
    end
  end

  always @(posedge clk) begin
    if (win.valid && win.first && win.branch == '0 || (win.valid && win.first && BRANCHES > 1
        && !win.desc.branches[0])) begin
      for (int k = 0; k < cmd_window.size(); k++) begin
        if (cmd_window[k] == int'(win.desc.symbol)) begin
          automatic int shift_value = cmd_shift[k];
          automatic int step_value = cmd_step[k];
          automatic int jump_value = cmd_jump[k];
          fork
            begin
              wait_cycles(30);
              cmd_shift_value = SHIFT_W'(shift_value);
              cmd_step_value = STEP_W'(step_value);
              cmd_jump_value = jump_value != 0;
              cmd_pulse = 1'b1;
              @(negedge clk);
              if (cmd_level != 0) begin
                while (!sync.boundary) @(negedge clk);
                @(negedge clk);
              end
              cmd_pulse = 1'b0;
              cmd_jump_value = 1'b0;
            end
          join_none
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol counter preset
  // ---------------------------------------------------------------------------
  // The symbol counter is moved close to its wrap after the first window, so
  // the wrap comes within a few windows. The pattern counter is left alone.
  initial begin
    @(posedge rst_n);
    if (symbol_preset >= 0) begin
      @(posedge clk iff (win.valid && win.first));
      @(negedge clk);
      dut.u_win.count = SYM_W'(symbol_preset);
      $fdisplay(log_fd, "PRESET %0d", symbol_preset);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int expect_index[BRANCHES];

  initial begin
    for (int b = 0; b < BRANCHES; b++) begin
      expect_index[b] = -1;
      lat_win[b]      = -1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq.confirmed) begin
        $fdisplay(log_fd, "CONFIRM %0d %0d %0d %0d %0d%s %0d", fed - base, int'(acq.mode),
                  int'(acq.guard), int'(acq.frac_word), int'(acq.metric), latencies(),
                  int'(acq.peak_branch));
      end
      if (acq.change) begin
        $fdisplay(log_fd, "CHANGE %0d %0d %0d %0d %0d%s %0d", fed - base, int'(acq.mode),
                  int'(acq.guard), int'(acq.frac_word), int'(acq.metric), latencies(),
                  int'(acq.peak_branch));
      end
      if (acq.pulse_valid) begin
        $fdisplay(log_fd, "PULSE %0d %0d %0d", fed - base, int'(acq.pulse_lead),
                  int'(acq.pulse_trail));
      end
      if (win.abort != '0) begin
        last_abort = cycle;
        $fdisplay(log_fd, "ABORT %0d %0d", fed - base, win.abort);
        for (int b = 0; b < BRANCHES; b++) begin
          if (win.abort[b]) begin
            expect_index[b] = -1;
          end
        end
      end
      if (sync.boundary) begin
        automatic int lat = int'(cycle - strobe_at[fed]);
        if (lat_bnd < 0) begin
          lat_bnd = lat;
          $fdisplay(log_fd, "LATENCY boundary %0d", lat);
        end
        if (cycle != last_beat + 1 && cycle != last_abort + 1) begin
          errors++;
          $display("ERROR boundary %0d cycles after the last beat", cycle - last_beat);
        end
        $fdisplay(log_fd, "BND %0d %0d %0d %0d %0d", int'(sync.symbol), int'(sync.shift_applied),
                  int'(sync.step_applied), int'(sync.acc), fed - base);
      end
      if (stat.ev_branch_lost != '0) begin
        $fdisplay(log_fd, "LOST %0d %0d", fed - base, stat.ev_branch_lost);
      end
      if (cfg.land) begin
        land_cycle = cycle;
      end
      if (stat.ev_window_cut) begin
        $fdisplay(log_fd, "CUT %0d", fed - base);
      end
      if (win.valid && win.last) begin
        $fdisplay(log_fd, "LASTBEAT %0d %0d", win.desc.symbol, win.branch);
      end
      if (acq.dropout) begin
        $fdisplay(log_fd, "DROPOUT %0d %0d %0d", fed - base, stat.ev_branch_lost, win.abort);
        if (stat.ev_branch_lost == '0 && cycle != land_cycle + 1) begin
          errors++;
          $display("ERROR acq.dropout %0d cycles after cfg.land", cycle - land_cycle);
        end
        fork
          begin
            // A window completed on a branch ends at a boundary first
            @(posedge clk);
            if (sync.boundary) begin
              @(posedge clk);
            end
            if (sync.running || sync.collecting) begin
              errors++;
              $display("ERROR running %0b collecting %0b in the cycle after acq.dropout",
                       sync.running, sync.collecting);
            end
          end
        join_none
      end
      if (win.valid) begin
        automatic desc_t desc_copy = win.desc;
        automatic int desc_shift = int'(desc_copy.shift);
        automatic int b = int'(win.branch);
        automatic int unsigned word = samples[b][fed];
        automatic int lat = int'(cycle - strobe_at[fed]);
        automatic int order = (b == 1 && win.desc.branches[0]) ? 1 : 0;
        last_beat = cycle;
        if (lat_win[order] < 0) begin
          lat_win[order] = lat;
          $fdisplay(log_fd, "LATENCY beat %0d %0d", order, lat);
        end else if (lat != lat_win[order]) begin
          errors++;
          $display("ERROR beat %0d %0d cycles after the strobe, earlier %0d", order, lat,
                   lat_win[order]);
        end
        if (win.i !== word[31:16] || win.q !== word[15:0]) begin
          errors++;
          $display("ERROR window sample of branch %0d at %0d differs", b, fed);
        end
        if (win.first) begin
          if (win.index != 0) begin
            errors++;
            $display("ERROR first beat with index %0d", win.index);
          end
          if (b == 0 || !win.desc.branches[0]) begin
            $fdisplay(log_fd, "WIN %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                      win.desc.symbol, fed - base, int'(win.desc.mode), int'(win.desc.guard),
                      desc_shift, int'(win.desc.acc), int'(win.desc.generation),
                      int'(win.desc.bank), int'(win.desc.branches), int'(win.desc.disc.restart),
                      int'(win.desc.disc.commit), int'(win.desc.disc.branch_set),
                      int'(win.desc.pattern), int'(win.desc.disc.timing));
          end
        end else if (int'(win.index) != expect_index[b]) begin
          errors++;
          $display("ERROR branch %0d index %0d, expected %0d", b, win.index, expect_index[b]);
        end
        if (win.last != (int'(win.index) == int'(fft_size(win.desc.mode)) - 1)) begin
          errors++;
          $display("ERROR last flag at index %0d", win.index);
        end
        expect_index[b] = int'(win.index) + 1;
      end
    end
  end

endmodule
