// =============================================================================
// tb_fft.sv : jcs_fft unit testbench, results checked by NumPy
// =============================================================================
module tb_fft;
  import jcs_pkg::*;

`ifdef TB_BRANCHES
  localparam int BRANCHES = `TB_BRANCHES;
`else
  localparam int BRANCHES = 1;
`endif

  localparam int WATCHDOG = 6_000_000;

  // Window patterns
  localparam int PAT_RANDOM = 0;
  localparam int PAT_FULL = 1;
  localparam int PAT_TONE = 2;
  localparam int PAT_IMPULSE = 3;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  jcs_cfg_if cfg ();
  jcs_win_if win ();
  jcs_car_if car ();
  jcs_cplx_if grid ();
  jcs_cplx_if prof ();
  jcs_stat_if stat ();

  jcs_fft #(
      .BRANCHES(BRANCHES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .win  (win),
      .car  (car),
      .grid (grid),
      .prof (prof),
      .stat (stat)
  );

  int    log_fd;
  string test_name;
  int    errors;
  longint cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int clip16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // One component of a test sample; amplitude is a power of two
  function automatic void make_sample(int pattern, int size, int t, int amp_log, int tone_bin,
                                      int width, output int re, output int im);
    int  top;
    real phase;
    top = 1 << amp_log;
    case (pattern)
      PAT_RANDOM: begin
        re = $signed($urandom_range(0, 2 * top - 1)) - top;
        im = $signed($urandom_range(0, 2 * top - 1)) - top;
      end
      PAT_FULL: begin
        re = ($urandom_range(0, 1) == 1) ? (1 << (width - 1)) - 1 : -(1 << (width - 1));
        im = ($urandom_range(0, 1) == 1) ? (1 << (width - 1)) - 1 : -(1 << (width - 1));
      end
      PAT_TONE: begin
        phase = 2.0 * 3.14159265358979 * real'(tone_bin) * real'(t) / real'(size);
        re    = int'($floor(real'(top - 1) * $cos(phase) + 0.5));
        im    = int'($floor(real'(top - 1) * $sin(phase) + 0.5));
      end
      default: begin
        re = (t == tone_bin) ? top - 1 : 0;
        im = (t == tone_bin) ? -(top / 2) : 0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Window driver
  // ---------------------------------------------------------------------------
  int sent_windows;
  longint last_sample_cycle[int];

  // Drivers change inputs with blocking assignments at the falling edge
  task automatic idle_win();
    win.valid = 1'b0;
    win.first = 1'b0;
    win.last  = 1'b0;
    win.abort = '0;
  endtask

  // Sends one window of every branch in the set, interleaved per sample.
  // cycles: clock cycles per sample slot. abort_at: sample where the last
  // branch of the set is aborted, -1 for none.
  task automatic send_window(int symbol, int mode, int guard, logic [1:0] branches, int cycles,
                             int pattern[2], int amp_log[2], int tone_bin[2], int abort_at = -1,
                             bit immediate = 1'b0);
    int    size;
    int    re [2][];
    int    im [2][];
    desc_t desc;
    int    aborted;
    size          = 2048 << mode;
    desc          = '0;
    desc.symbol   = SYM_W'(symbol);
    desc.mode     = mode_e'(mode);
    desc.guard    = guard_e'(guard);
    desc.branches = branches;
    aborted       = -1;
    for (int b = 0; b < 2; b++) begin
      re[b] = new[size];
      im[b] = new[size];
      if (branches[b]) begin
        for (int t = 0; t < size; t++) begin
          make_sample(pattern[b], size, t, amp_log[b], tone_bin[b], 16, re[b][t], im[b][t]);
          re[b][t] = clip16(re[b][t]);
          im[b][t] = clip16(im[b][t]);
        end
      end
    end
    for (int t = 0; t < size; t++) begin
      int used;
      used = 0;
      for (int b = 0; b < 2; b++) begin
        if (branches[b] && aborted != b) begin
          // An immediate window starts at the falling edge the caller is at
          if (!(immediate && t == 0 && used == 0)) @(negedge clk);
          idle_win();
          if (t == abort_at && (b == 1 || !branches[1])) begin
            win.abort = 2'(1 << b);
            aborted   = b;
            $fdisplay(log_fd, "A %0d %0d", symbol, b);
          end else begin
            win.valid  = 1'b1;
            win.branch = BRANCH_W'(b);
            win.index  = BIN_W'(t);
            win.first  = (t == 0);
            win.last   = (t == size - 1);
            win.i      = SMP_W'(re[b][t]);
            win.q      = SMP_W'(im[b][t]);
            win.desc   = desc;
            // Taken at the next rising edge
            if (t == size - 1) last_sample_cycle[symbol] = cycle + 1;
          end
          used++;
        end
      end
      for (int c = used; c < cycles; c++) begin
        @(negedge clk);
        idle_win();
      end
    end
    @(negedge clk);
    idle_win();
    for (int b = 0; b < 2; b++) begin
      if (branches[b] && aborted != b) begin
        $fdisplay(log_fd, "W %0d %0d %0d", symbol, b, mode);
        for (int t = 0; t < size; t++) begin
          $fdisplay(log_fd, "%0d %0d", re[b][t], im[b][t]);
        end
      end
    end
    sent_windows++;
  endtask

  task automatic gap(int samples, int cycles);
    repeat (samples * cycles) begin
      @(negedge clk);
      idle_win();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Carrier monitor
  // ---------------------------------------------------------------------------
  int     symbols_out;
  int     overruns;
  longint sos_cycle       [int];
  longint eos_cycle       [int];
  int     last_eos_symbol;
  event   eos_seen;
  desc_t  held_desc;

  always @(posedge clk) begin
    if (rst_n && car.valid) begin
      if (car.sos) begin
        held_desc = car.desc;
        sos_cycle[int'(car.desc.symbol)] = cycle;
      end else if (car.desc != held_desc) begin
        $display("ERROR: car.desc changed inside a symbol at carrier %0d", car.index);
        errors++;
      end
      $fdisplay(log_fd, "C %0d %0d %0d %0d %0d %0d %0d %0d", car.desc.symbol, car.branch,
                car.index, car.i, car.q, car.exponent, car.sos, car.eos);
      if (car.sp || car.sp_sign || car.cp) begin
        $display("ERROR: pilot flags not zero");
        errors++;
      end
      if (car.eos) begin
        symbols_out++;
        eos_cycle[int'(car.desc.symbol)] = cycle;
        last_eos_symbol = int'(car.desc.symbol);
        ->eos_seen;
      end
    end
    if (rst_n && stat.ev_overrun) begin
      overruns++;
      $fdisplay(log_fd, "O");
    end
  end

  // ---------------------------------------------------------------------------
  // Grid driver and profile monitor
  // ---------------------------------------------------------------------------
  int     profiles_out;
  longint grid_start_cycle;
  longint prof_last_cycle;
  longint profile_work;
  event   prof_done;

  task automatic send_grid(int pattern, int amp_log, int tone_bin, int exponent);
    int re[];
    int im[];
    re = new[GRID_N];
    im = new[GRID_N];
    for (int t = 0; t < GRID_N; t++) begin
      make_sample(pattern, GRID_N, t, amp_log, tone_bin, FFT_W, re[t], im[t]);
      if (re[t] > 131071) re[t] = 131071;
      if (im[t] > 131071) im[t] = 131071;
    end
    $fdisplay(log_fd, "G %0d", exponent);
    for (int t = 0; t < GRID_N; t++) begin
      $fdisplay(log_fd, "%0d %0d", re[t], im[t]);
    end
    // The point driven at a falling edge is taken at the next rising edge
    // when ready is already high
    for (int t = 0; t < GRID_N;) begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) begin
        grid.valid = 1'b0;
        continue;
      end
      grid.valid    = 1'b1;
      grid.index    = BIN_W'(t);
      grid.last     = (t == GRID_N - 1);
      grid.i        = FFT_W'(re[t]);
      grid.q        = FFT_W'(im[t]);
      grid.exponent = EXP_W'(exponent);
      if (grid.ready) begin
        if (t == 0) grid_start_cycle = cycle + 1;
        t++;
      end
    end
    @(negedge clk);
    grid.valid = 1'b0;
    grid.last  = 1'b0;
  endtask

  // Profile consumer, ready at random with stretches held low in test stall
  bit     prof_stall;
  int     prof_low;
  longint prof_wait;

  always @(negedge clk) begin
    if (!prof_stall) begin
      prof.ready = 1'b1;
    end else if (prof_low > 0) begin
      prof_low--;
      prof.ready = 1'b0;
    end else begin
      if ($urandom_range(0, 255) == 0) prof_low = $urandom_range(50, 400);
      prof.ready = ($urandom_range(0, 1) == 1);
    end
  end

  always @(posedge clk) begin
    if (rst_n && prof.valid && !prof.ready) prof_wait++;
    if (rst_n && prof.valid && prof.ready) begin
      $fdisplay(log_fd, "P %0d %0d %0d %0d %0d", prof.index, prof.i, prof.q, prof.exponent,
                prof.last);
      if (prof.last) begin
        profiles_out++;
        prof_last_cycle = cycle;
        profile_work = prof_last_cycle - grid_start_cycle;
        ->prof_done;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and restart
  // ---------------------------------------------------------------------------
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_win();
    grid.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    $fdisplay(log_fd, "X");
  endtask

  task automatic do_restart();
    @(negedge clk);
    cfg.restart = 1'b1;
    idle_win();
    grid.valid = 1'b0;
    @(negedge clk);
    cfg.restart = 1'b0;
    $fdisplay(log_fd, "X");
  endtask

  task automatic wait_symbol(int symbol);
    while (!eos_cycle.exists(symbol)) @(eos_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int pattern [2];
  int amp_log [2];
  int tone_bin[2];

  // All sizes and patterns, a window at a time, each followed by a profile
  task automatic test_sizes();
    int symbol;
    symbol = 0;
    for (int mode = 0; mode < 3; mode++) begin
      for (int p = 0; p < 4; p++) begin
        pattern  = '{p, (p + 1) % 4};
        amp_log  = '{15, 15};
        tone_bin = '{37 << mode, 5};
        if (p == PAT_IMPULSE) tone_bin = '{5, 700};
        send_window(symbol, mode, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
        wait_symbol(symbol);
        if (p == 0) begin
          $display("LATENCY mode %0d branches %0d: last sample to first carrier %0d cycles", mode,
                   BRANCHES, sos_cycle[symbol] - last_sample_cycle[symbol]);
        end
        repeat (20) @(posedge clk);
        send_grid((p + mode) % 4, 17, 19, mode + p);
        @(prof_done);
        symbol++;
      end
    end
  endtask

  // Amplitude growing then shrinking by one bit per window
  task automatic test_exponent();
    int symbol;
    symbol = 0;
    for (int step = 0; step < 24; step++) begin
      int level;
      level    = (step < 12) ? step + 4 : 27 - step;
      pattern  = '{PAT_RANDOM, PAT_TONE};
      amp_log  = '{level, level};
      tone_bin = '{0, 11};
      send_window(symbol, 0, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
      wait_symbol(symbol);
      if (step % 4 == 0) begin
        send_grid(PAT_RANDOM, level + 2, 0, 1);
        @(prof_done);
      end
      symbol++;
    end
  endtask

  // Shortest symbol, mode 1 guard 1/32, windows back to back; the grid comes
  // a little after each read-out, as from the equalizer.
  task automatic test_back_to_back(int cycles, int count);
    longint work_max;
    longint latency;
    fork
      begin
        for (int symbol = 0; symbol < count; symbol++) begin
          pattern  = '{PAT_RANDOM, PAT_RANDOM};
          amp_log  = '{13, 14};
          tone_bin = '{0, 0};
          send_window(symbol, 0, 3, BRANCHES == 2 ? 2'b11 : 2'b01, cycles, pattern, amp_log,
                      tone_bin);
          gap(64, cycles);
        end
      end
      begin
        for (int symbol = 0; symbol < count; symbol++) begin
          longint work;
          wait_symbol(symbol);
          repeat (200) @(posedge clk);
          send_grid(PAT_RANDOM, 16, 0, 2);
          @(prof_done);
          work    = (eos_cycle[symbol] - last_sample_cycle[symbol]) + profile_work;
          latency = sos_cycle[symbol] - last_sample_cycle[symbol];
          if (work > work_max) work_max = work;
          $display("symbol %0d: latency %0d, transforms and read-out %0d, profile %0d, work %0d",
                   symbol, latency, eos_cycle[symbol] - last_sample_cycle[symbol], profile_work,
                   work);
          if (last_sample_cycle.exists(
                  symbol + 1
              ) && prof_last_cycle > last_sample_cycle[symbol+1]) begin
            $display("ERROR: work of symbol %0d ended after window %0d", symbol, symbol + 1);
            errors++;
          end
        end
      end
    join
    $display("BUDGET branches %0d: latency last sample to first carrier %0d cycles", BRANCHES,
             latency);
    $display(
        "BUDGET branches %0d: work per symbol %0d cycles, %0.1f%% of the %0d-cycle symbol at 48 cycles per sample (plan %0d, 40%%), %0.1f%% at %0d cycles per sample",
        BRANCHES, work_max, 100.0 * real'(work_max) / 101376.0, 101376, 40698,
        100.0 * real'(work_max) / real'(2112 * cycles), cycles);
    $fdisplay(log_fd, "B %0d %0d", work_max, latency);
    if (overruns != 0) begin
      $display("ERROR: %0d overruns", overruns);
      errors++;
    end
  endtask

  // Reset and restart in the middle of transforms and read-out
  task automatic test_reset();
    pattern  = '{PAT_RANDOM, PAT_TONE};
    amp_log  = '{15, 14};
    tone_bin = '{0, 100};
    // Reset during the stages of a mode 3 transform
    send_window(0, 2, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
    repeat (20000) @(posedge clk);
    do_reset(3);
    // A window in the first cycle after reset
    send_window(1, 0, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin, -1, 1'b1);
    wait_symbol(1);
    // Restart during read-out
    send_window(2, 1, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
    while (!sos_cycle.exists(2)) @(posedge clk);
    repeat (500) @(posedge clk);
    do_restart();
    send_window(3, 1, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin, -1, 1'b1);
    wait_symbol(3);
    // Restart during a half-collected window and during a profile
    fork
      send_window(4, 0, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
      begin
        repeat (1000) @(posedge clk);
        do_restart();
      end
    join_any
    disable fork;
    fork
      send_grid(PAT_RANDOM, 17, 0, 0);
      begin
        while (!grid.ready) @(posedge clk);
        repeat (3000) @(posedge clk);
        do_restart();
      end
    join_any
    disable fork;
    @(negedge clk);
    grid.valid = 1'b0;
    send_window(5, 0, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
    wait_symbol(5);
    send_grid(PAT_TONE, 16, 3, 0);
    @(prof_done);
  endtask

  // Branch aborts and overrun, every window leaves as a symbol or a drop
  task automatic test_drops();
    pattern  = '{PAT_RANDOM, PAT_RANDOM};
    amp_log  = '{15, 15};
    tone_bin = '{0, 0};
    if (BRANCHES == 2) begin
      send_window(0, 0, 0, 2'b11, 2, pattern, amp_log, tone_bin, 700);
      wait_symbol(0);
      send_window(1, 1, 0, 2'b10, 1, pattern, amp_log, tone_bin);
      wait_symbol(1);
    end
    // Windows with no gap and no time to transform: some must be refused
    for (int symbol = 2; symbol < 10; symbol++) begin
      send_window(symbol, 2, 0, BRANCHES == 2 ? 2'b11 : 2'b01, 1, pattern, amp_log, tone_bin);
    end
    repeat (400000) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string log_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizes";
    if (!$value$plusargs("log=%s", log_name)) log_name = "fft.log";
    log_fd = $fopen(log_name, "w");
    $fdisplay(log_fd, "T %s %0d", test_name, BRANCHES);
    errors      = 0;
    rst_n       = 1'b0;
    cfg.restart = 1'b0;
    cfg.land    = 1'b0;
    cfg.cfg     = '0;
    cfg.pilot   = '0;
    grid.valid  = 1'b0;
    prof.ready  = 1'b1;
    idle_win();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "sizes":    test_sizes();
      "exponent": test_exponent();
      "b2b":      test_back_to_back(24, 6);
      "reset":    test_reset();
      "drops":    test_drops();
      "stall": begin
        prof_stall = 1'b1;
        test_sizes();
        $display("tb_fft stall: profile held %0d cycles by the consumer", prof_wait);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase
    repeat (100) @(posedge clk);
    $fdisplay(log_fd, "E %0d %0d %0d %0d", sent_windows, symbols_out, overruns, errors);
    $fclose(log_fd);
    $display("tb_fft %s: %0d windows, %0d symbols, %0d profiles, %0d overruns, %0d errors",
             test_name, sent_windows, symbols_out, profiles_out, overruns, errors);
    if (errors != 0) $fatal(1, "testbench errors");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
