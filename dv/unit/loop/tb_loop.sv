// =============================================================================
// tb_loop.sv : jcs_loop testbench replaying reference scenarios
// =============================================================================
module tb_loop;
  import jcs_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic count_clear;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  jcs_cfg_if cfg_bus ();
  jcs_acq_if acq_bus ();
  jcs_sync_if sync_bus ();
  jcs_err_if err_bus ();
  jcs_ctl_if ctl_bus ();
  jcs_stat_if stat_bus ();

  jcs_loop u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .acq  (acq_bus),
      .sync (sync_bus),
      .err  (err_bus),
      .ctl  (ctl_bus),
      .stat (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Pulse counters
  // ---------------------------------------------------------------------------
  int reacquire_count;
  int lock_count;
  int unlock_count;
  int reacquire_seen;
  int reacquire_now;
  int lock_now;
  int unlock_now;
  int lock_seen;
  int unlock_seen;

  always @(posedge clk) begin
    if (count_clear) begin
      reacquire_count <= 0;
      lock_count      <= 0;
      unlock_count    <= 0;
    end else if (rst_n) begin
      reacquire_count <= reacquire_count + int'(acq_bus.reacquire);
      lock_count      <= lock_count + int'(stat_bus.ev_lock);
      unlock_count    <= unlock_count + int'(stat_bus.ev_unlock);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus defaults
  // ---------------------------------------------------------------------------
  int errors;
  int checks;
  int line_number;
  int late_pending;
  int late_shift;
  int late_step;
  logic [SYM_W-1:0] late_symbol;
  int latency_max;
  int mode_now;
  int guard_now;

  task automatic idle_inputs();
    cfg_bus.cfg            = '0;
    cfg_bus.cfg.enable     = 1'b1;
    cfg_bus.cfg.delay      = {12{2'd2}};
    cfg_bus.pilot          = '0;
    cfg_bus.land           = 1'b0;
    cfg_bus.restart        = 1'b0;
    cfg_bus.tbl_data       = '0;
    acq_bus.confirmed      = 1'b0;
    acq_bus.change         = 1'b0;
    acq_bus.dropout        = 1'b0;
    acq_bus.mode           = MODE_1;
    acq_bus.guard          = GUARD_1_4;
    acq_bus.frac_word      = '0;
    acq_bus.peak_branch    = '0;
    acq_bus.metric         = '0;
    acq_bus.pulse_valid    = 1'b0;
    acq_bus.pulse_lead     = '0;
    acq_bus.pulse_trail    = '0;
    sync_bus.running       = 1'b0;
    sync_bus.collecting    = 1'b0;
    sync_bus.boundary      = 1'b0;
    sync_bus.symbol        = '0;
    sync_bus.mode          = MODE_1;
    sync_bus.guard         = GUARD_1_4;
    sync_bus.shift_applied = '0;
    sync_bus.step_applied  = '0;
    sync_bus.acc           = '0;
    err_bus.valid          = 1'b0;
    err_bus.symbol         = '0;
    err_bus.terr           = '0;
    err_bus.terr_ok        = 1'b0;
    err_bus.cerr           = '0;
    err_bus.cerr_ok        = 1'b0;
    err_bus.energy         = '0;
    err_bus.ioff           = '0;
    err_bus.ioff_ok        = 1'b0;
    err_bus.phase          = '0;
    err_bus.phase_ok       = 1'b0;
    err_bus.prof_ok        = 1'b0;
    err_bus.prof_first     = '0;
    err_bus.prof_last      = '0;
    err_bus.coherent       = '1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic expect_value(string name, int got, int want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors < 20) begin
        $display("MISMATCH line %0d: %s = %0d, expected %0d", line_number, name, got, want);
      end
    end
  endtask

  // Window generator model: a negative shift stops at -Ng
  task automatic boundary(int shift_expected, int step_expected, logic [SYM_W-1:0] symbol);
    int shift_applied;
    int ng;
    ng = (2048 << mode_now) >> (2 + guard_now);
    shift_applied = ctl_bus.cmd_valid ? int'(ctl_bus.shift) : 0;
    if (shift_applied < -ng) begin
      shift_applied = -ng;
    end
    expect_value("applied shift", shift_applied, shift_expected);
    expect_value("applied step", ctl_bus.cmd_valid ? int'(ctl_bus.step) : 0, step_expected);
    sync_bus.shift_applied = SHIFT_W'(shift_applied);
    sync_bus.step_applied = ctl_bus.cmd_valid ? ctl_bus.step : '0;
    sync_bus.symbol = symbol;
    sync_bus.boundary = 1'b1;
    wait_cycles(1);
    sync_bus.boundary = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Scenario replay
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    string text;
    int    fd;
    int    code;
    int    v [20];
    byte   kind;

    idle_inputs();
    errors = 0;
    checks = 0;
    reacquire_seen = 0;
    lock_seen = 0;
    unlock_seen = 0;
    line_number = 0;
    late_pending = 0;
    latency_max = 0;
    mode_now = 0;
    guard_now = 0;
    if (!$value$plusargs("scn=%s", path)) begin
      $fatal(1, "no +scn=<file>");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    count_clear = 1'b1;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    count_clear = 1'b0;
    wait_cycles(2);

    while (!$feof(
        fd
    )) begin
      code = $fgets(text, fd);
      if (code == 0) begin
        break;
      end
      line_number++;
      kind = text[0];
      case (kind)
        "K": begin
          code = $sscanf(
              text,
              "K %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15],
              v[16],
              v[17]
          );
          cfg_bus.cfg.enable = v[0][0];
          cfg_bus.cfg.gain_force = gain_force_e'(v[1]);
          cfg_bus.cfg.gain_acq.t_kp = GAIN_W'(v[2]);
          cfg_bus.cfg.gain_acq.t_kd = GAIN_W'(v[3]);
          cfg_bus.cfg.gain_acq.c_kp = GAIN_W'(v[4]);
          cfg_bus.cfg.gain_acq.c_ki = GAIN_W'(v[5]);
          cfg_bus.cfg.gain_acq.r_k = GAIN_W'(v[6]);
          cfg_bus.cfg.gain_trk.t_kp = GAIN_W'(v[7]);
          cfg_bus.cfg.gain_trk.t_kd = GAIN_W'(v[8]);
          cfg_bus.cfg.gain_trk.c_kp = GAIN_W'(v[9]);
          cfg_bus.cfg.gain_trk.c_ki = GAIN_W'(v[10]);
          cfg_bus.cfg.gain_trk.r_k = GAIN_W'(v[11]);
          cfg_bus.cfg.delay = {12{v[12][1:0]}};
          cfg_bus.cfg.lock.terr_thr = 16'(v[13]);
          cfg_bus.cfg.lock.cerr_thr = 16'(v[14]);
          cfg_bus.cfg.lock.energy_thr = 16'(v[15]);
          cfg_bus.cfg.lock.lock_count = 4'(v[16]);
          cfg_bus.cfg.lock.loss_count = 4'(v[17]);
          wait_cycles(4);
        end

        "C": begin
          code = $sscanf(text, "C %d %d %d %d", v[0], v[1], v[2], v[3]);
          mode_now = v[0];
          guard_now = v[1];
          acq_bus.mode = mode_e'(v[0]);
          acq_bus.guard = guard_e'(v[1]);
          acq_bus.frac_word = NCO_W'(v[2]);
          acq_bus.peak_branch = BRANCH_W'(v[3]);
          acq_bus.confirmed = 1'b1;
          sync_bus.mode = mode_e'(v[0]);
          sync_bus.guard = guard_e'(v[1]);
          sync_bus.running = 1'b1;
          wait_cycles(1);
          acq_bus.confirmed = 1'b0;
          wait_cycles(4);
        end

        "P": begin
          code = $sscanf(text, "P %d %d", v[0], v[1]);
          acq_bus.pulse_lead = BIN_W'(v[0]);
          acq_bus.pulse_trail = BIN_W'(v[1]);
          acq_bus.pulse_valid = 1'b1;
          wait_cycles(1);
          acq_bus.pulse_valid = 1'b0;
          wait_cycles(4);
        end

        "H": begin
          code = $sscanf(text, "H %d", v[0]);
          acq_bus.peak_branch = BRANCH_W'(v[0]);
          acq_bus.change = 1'b1;
          wait_cycles(1);
          acq_bus.change = 1'b0;
          wait_cycles(4);
        end

        "D": begin
          // With arguments, a confirmation arrives in the cycle of the dropout
          code = $sscanf(text, "D %d %d %d", v[0], v[1], v[2]);
          if (code == 3) begin
            acq_bus.mode        = mode_e'(v[0]);
            acq_bus.guard       = guard_e'(v[1]);
            acq_bus.frac_word   = NCO_W'(v[2]);
            acq_bus.peak_branch = '0;
            acq_bus.confirmed   = 1'b1;
          end
          acq_bus.dropout = 1'b1;
          wait_cycles(1);
          acq_bus.dropout   = 1'b0;
          acq_bus.confirmed = 1'b0;
          sync_bus.running  = 1'b0;
          wait_cycles(4);
        end

        "Z": begin
          // Dropout and soft restart in one cycle
          acq_bus.dropout = 1'b1;
          cfg_bus.restart = 1'b1;
          wait_cycles(1);
          acq_bus.dropout  = 1'b0;
          cfg_bus.restart  = 1'b0;
          sync_bus.running = 1'b0;
          wait_cycles(4);
        end

        "S": begin
          // The next line lands in the first cycle after the restart
          cfg_bus.restart = 1'b1;
          wait_cycles(1);
          cfg_bus.restart = 1'b0;
        end

        "R": begin
          // The next line lands in the first cycle after reset
          rst_n = 1'b0;
          wait_cycles(3);
          rst_n = 1'b1;
        end

        "B": begin
          code = $sscanf(text, "B %d %d %d", v[0], v[1], v[2]);
          boundary(v[0], v[1], SYM_W'(v[2]));
          wait_cycles(8);
        end

        // Boundary held back until the next error is being processed
        "J": begin
          code = $sscanf(text, "J %d %d %d", late_shift, late_step, late_symbol);
          late_pending = 1;
        end

        "E": begin
          code = $sscanf(
              text,
              "E %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13]
          );
          err_bus.symbol = SYM_W'(v[0]);
          err_bus.terr = TERR_W'(v[1]);
          err_bus.terr_ok = v[2][0];
          err_bus.cerr = ANG_W'(v[3]);
          err_bus.cerr_ok = v[4][0];
          err_bus.energy = METRIC_W'(v[5]);
          err_bus.ioff = IOFF_W'(v[6]);
          err_bus.ioff_ok = v[7][0];
          err_bus.phase = 2'(v[8]);
          err_bus.phase_ok = v[9][0];
          err_bus.prof_ok = v[10][0];
          err_bus.prof_first = SHIFT_W'(v[11]);
          err_bus.prof_last = SHIFT_W'(v[12]);
          err_bus.coherent = MAX_BRANCHES'(v[13]);
          err_bus.valid = 1'b1;
          wait_cycles(1);
          err_bus.valid = 1'b0;
          if (late_pending != 0) begin
            wait_cycles(10);
            boundary(late_shift, late_step, late_symbol);
            late_pending = 0;
          end
          // Results must be ready well before the next boundary
          for (int cycle = 1; cycle <= 160; cycle++) begin
            if (!u_dut.err_pending_q && !u_dut.calc_wait_q) begin
              if (cycle > latency_max) begin
                latency_max = cycle;
              end
              break;
            end
            wait_cycles(1);
          end
          expect_value("error processed", int'(u_dut.err_pending_q || u_dut.calc_wait_q), 0);
          wait_cycles(4);
        end

        "X": begin
          code = $sscanf(
              text,
              "X %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15],
              v[16],
              v[17],
              v[18]
          );
          expect_value("state", int'(ctl_bus.state), v[0]);
          expect_value("nco_corr", int'(ctl_bus.nco_corr), v[1]);
          expect_value("rate", int'(ctl_bus.rate), v[2]);
          expect_value("r", int'(ctl_bus.r), v[3]);
          expect_value("cmd_valid", int'(ctl_bus.cmd_valid), v[4]);
          expect_value("shift", int'(ctl_bus.shift), v[5]);
          expect_value("step", int'(ctl_bus.step), v[6]);
          expect_value("sp_phase", int'(ctl_bus.sp_phase), v[7]);
          expect_value("sp_phase_ok", int'(ctl_bus.sp_phase_ok), v[8]);
          expect_value("lock_timing", int'(stat_bus.lock_timing), v[9]);
          expect_value("lock_carrier", int'(stat_bus.lock_carrier), v[10]);
          expect_value("lock_pattern", int'(stat_bus.lock_pattern), v[11]);
          expect_value("timing_jump", int'(ctl_bus.timing_jump), v[15]);
          expect_value("branch_good", int'(ctl_bus.branch_good), v[16]);
          expect_value("profile_symbols", int'(ctl_bus.profile_symbols), v[17]);
          expect_value("primary", int'(ctl_bus.primary), v[18]);
          // A pulse still on the bus is counted at the next edge, so count it here
          reacquire_now = reacquire_count + int'(acq_bus.reacquire);
          lock_now = lock_count + int'(stat_bus.ev_lock);
          unlock_now = unlock_count + int'(stat_bus.ev_unlock);
          expect_value("reacquire pulses", reacquire_now - reacquire_seen, v[12]);
          expect_value("ev_lock pulses", lock_now - lock_seen, v[13]);
          expect_value("ev_unlock pulses", unlock_now - unlock_seen, v[14]);
          expect_value("stat.state", int'(stat_bus.state), v[0]);
          expect_value("stat.carrier_offset", int'(stat_bus.carrier_offset), v[1]);
          expect_value("stat.timing_rate", int'(stat_bus.timing_rate), v[2]);
          expect_value("stat.guard_offset", int'(stat_bus.guard_offset), v[3]);
          reacquire_seen = reacquire_now;
          lock_seen = lock_now;
          unlock_seen = unlock_now;
        end

        "Q": begin
          break;
        end

        default: begin
          $display("unparsed line %0d: %s", line_number, text);
          errors++;
        end
      endcase
    end
    $fclose(fd);

    $display("%0d lines, %0d checks, %0d mismatches", line_number, checks, errors);
    $display("longest error-to-result latency %0d cycles", latency_max + 1);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (5_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
