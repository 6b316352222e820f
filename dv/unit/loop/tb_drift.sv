// =============================================================================
// tb_drift.sv : jcs_loop and jcs_ddc closed loop under sampling drift
// =============================================================================
module tb_drift;
  import jcs_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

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
  jcs_fs_if fs_bus ();

  logic [ADC_W-1:0] adc_data;
  logic             adc_valid;

  jcs_ddc #(
      .BRANCH(0)
  ) u_ddc (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .cfg      (cfg_bus),
      .ctl      (ctl_bus),
      .sync     (sync_bus),
      .fs       (fs_bus)
  );

  jcs_loop u_loop (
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
  // Scenario
  // ---------------------------------------------------------------------------
  localparam real PI = 3.14159265358979323846;
  localparam int TONE_LOW = -1;  // bins of the two timing tones
  localparam int TONE_HIGH = 2;
  localparam real AMPLITUDE = 700.0;
  localparam int MAX_N = 8192;

  int  mode_arg;
  int  guard_arg;
  int  symbols;
  int  settle;
  real ppm;
  real initial_error;
  real noise;
  real step_size;
  int  step_symbol;
  int  fft_n;
  int  guard_n;
  real eps;

  // ---------------------------------------------------------------------------
  // ADC: two tones sampled at the offset clock, IF from the receiver clock
  // ---------------------------------------------------------------------------
  // The IF carrier is taken on the receiver's own sample count, so the clock
  // offset shows as timing drift only and the carrier loop has no work.
  longint adc_index;
  int     adc_timer;
  bit     adc_run;
  real    tx_start;
  real    tx_jump;

  function automatic int adc_sample(longint m);
    real t;
    real re;
    real im;
    real carrier;
    t = tx_start + tx_jump + real'(m) / (8.0 * (1.0 + eps));
    re = $cos(2.0 * PI * TONE_LOW * t / fft_n) + $cos(2.0 * PI * TONE_HIGH * t / fft_n);
    im = $sin(2.0 * PI * TONE_LOW * t / fft_n) + $sin(2.0 * PI * TONE_HIGH * t / fft_n);
    carrier = 2.0 * PI * real'(m % 16) * 3.0 / 16.0;
    return $rtoi($floor(AMPLITUDE * (re * $cos(carrier) - im * $sin(carrier)) + 0.5));
  endfunction

  always @(posedge clk) begin
    adc_valid <= 1'b0;
    if (!rst_n || !adc_run) begin
      adc_timer <= 6;
    end else if (adc_timer <= 1) begin
      adc_timer <= 6;
      adc_valid <= 1'b1;
      adc_data  <= ADC_W'(adc_sample(adc_index));
      adc_index <= adc_index + 1;
    end else begin
      adc_timer <= adc_timer - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window generator
  // ---------------------------------------------------------------------------
  typedef enum {
    WG_IDLE,
    WG_WAIT,
    WG_COLLECT,
    WG_GAP
  } wg_state_e;

  wg_state_e wg_state;
  int wait_left;
  int gap_left;
  int index;
  int window;
  real sample_i[MAX_N];
  real sample_q[MAX_N];
  bit window_done;

  logic signed [SHIFT_W-1:0] applied_shift;
  logic signed [STEP_W-1:0] applied_step;

  function automatic logic signed [SHIFT_W-1:0] clipped(logic signed [SHIFT_W-1:0] shift);
    return (int'(shift) < -guard_n) ? -SHIFT_W'(guard_n) : shift;
  endfunction

  always @(posedge clk) begin
    sync_bus.boundary <= 1'b0;
    window_done       <= 1'b0;
    if (!rst_n) begin
      wg_state            <= WG_IDLE;
      window              <= 0;
      sync_bus.collecting <= 1'b0;
      sync_bus.running    <= 1'b0;
    end else if (fs_bus.valid) begin
      case (wg_state)
        WG_WAIT: begin
          if (wait_left == 0) begin
            window_position = sample_position;
            sample_i[0]         <= real'(fs_bus.i);
            sample_q[0]         <= real'(fs_bus.q);
            index               <= 1;
            wg_state            <= WG_COLLECT;
            sync_bus.collecting <= 1'b1;
          end else begin
            wait_left <= wait_left - 1;
          end
        end
        WG_COLLECT: begin
          sample_i[index] <= real'(fs_bus.i);
          sample_q[index] <= real'(fs_bus.q);
          index           <= index + 1;
          if (index == fft_n - 1) begin
            applied_shift          <= ctl_bus.cmd_valid ? clipped(ctl_bus.shift) : '0;
            applied_step           <= ctl_bus.cmd_valid ? ctl_bus.step : '0;
            gap_left               <= guard_n + (ctl_bus.cmd_valid ? int'(clipped(ctl_bus.shift)) : 0);
            sync_bus.boundary      <= 1'b1;
            sync_bus.symbol        <= SYM_W'(window);
            sync_bus.shift_applied <= ctl_bus.cmd_valid ? clipped(ctl_bus.shift) : '0;
            sync_bus.step_applied  <= ctl_bus.cmd_valid ? ctl_bus.step : '0;
            sync_bus.collecting    <= 1'b0;
            window_done            <= 1'b1;
            wg_state               <= WG_GAP;
          end
        end
        WG_GAP: begin
          if (gap_left == 0) begin
            window_position = sample_position;
            sample_i[0]         <= real'(fs_bus.i);
            sample_q[0]         <= real'(fs_bus.q);
            index               <= 1;
            window              <= window + 1;
            wg_state            <= WG_COLLECT;
            sync_bus.collecting <= 1'b1;
          end else begin
            gap_left <= gap_left - 1;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Latency check of the down-converter
  // ---------------------------------------------------------------------------
  // Every fs sample is traced back to its Farrow position P (2 Fs samples), and
  // the specified latency puts it at ADC sample 4 P + 55. The tone phases of
  // the first sample of each window must agree with that instant.
  localparam real LATENCY_ADC = 55.0;

  longint farrow_inputs;
  real    trigger_position[$];
  real    sample_position;
  real    window_position;

  always @(posedge clk) begin
    if (!rst_n) begin
      farrow_inputs = 0;
      trigger_position.delete();
    end else begin
      if (u_ddc.u_farrow.trigger) begin
        trigger_position.push_back(real'(farrow_inputs - 2) +
                                   real'(u_ddc.u_farrow.fraction[30-:16]) / 65536.0);
      end
      if (u_ddc.u_farrow.in_valid) begin
        farrow_inputs++;
      end
      if (u_ddc.u_farrow.out_valid && trigger_position.size() > 0) begin
        sample_position = trigger_position.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timing measurement from the tone phases
  // ---------------------------------------------------------------------------
  // The phase difference of the two tones gives the window start on the
  // transmitter's timeline modulo N/3. The first window defines the origin,
  // moved by the initial error of the scenario.
  real origin;
  bit  origin_set;
  real measured[1024];
  real latency[1024];

  function automatic real wrap(real value, real period);
    real folded;
    folded = value - period * $floor(value / period + 0.5);
    return folded;
  endfunction

  function automatic real window_start();
    real low_re, low_im, high_re, high_im;
    real angle_low, angle_high;
    low_re  = 0.0;
    low_im  = 0.0;
    high_re = 0.0;
    high_im = 0.0;
    for (int k = 0; k < fft_n; k++) begin
      real a_low, a_high;
      a_low   = -2.0 * PI * TONE_LOW * k / fft_n;
      a_high  = -2.0 * PI * TONE_HIGH * k / fft_n;
      low_re  += sample_i[k] * $cos(a_low) - sample_q[k] * $sin(a_low);
      low_im  += sample_i[k] * $sin(a_low) + sample_q[k] * $cos(a_low);
      high_re += sample_i[k] * $cos(a_high) - sample_q[k] * $sin(a_high);
      high_im += sample_i[k] * $sin(a_high) + sample_q[k] * $cos(a_high);
    end
    angle_low  = $atan2(low_im, low_re);
    angle_high = $atan2(high_im, high_re);
    return wrap(angle_high - angle_low, 2.0 * PI) * fft_n /
        (2.0 * PI * (TONE_HIGH - TONE_LOW));
  endfunction

  // Gaussian noise for the reported error
  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(1_000_000, 1)) / 1_000_001.0);
    u2 = (real'($urandom_range(1_000_000, 0)) / 1_000_001.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // ---------------------------------------------------------------------------
  // Error delivery, half a window after the boundary
  // ---------------------------------------------------------------------------
  int  deliver_timer;
  int  deliver_symbol;
  real deliver_error;

  always @(posedge clk) begin
    err_bus.valid <= 1'b0;
    if (!rst_n) begin
      deliver_timer <= 0;
      origin_set    <= 1'b0;
    end else begin
      if (window_done) begin
        real start;
        real error;
        start = window_start();
        if (!origin_set) begin
          origin     = start - initial_error;
          origin_set <= 1'b1;
        end
        error = wrap(start - (origin_set ? origin : start - initial_error)
                     - real'(window) * real'(fft_n + guard_n),
                     real'(fft_n) / (TONE_HIGH - TONE_LOW));
        if (window < 1024) begin
          measured[window] = error;
          latency[window] = wrap(start - (tx_start + (4.0 * window_position + LATENCY_ADC) /
                                          (8.0 * (1.0 + eps))),
                                 real'(fft_n) / (TONE_HIGH - TONE_LOW));
        end
        deliver_error  <= error + noise * gauss();
        deliver_symbol <= window;
        deliver_timer  <= fft_n * 24;
      end else if (deliver_timer > 1) begin
        deliver_timer <= deliver_timer - 1;
      end else if (deliver_timer == 1) begin
        deliver_timer     <= 0;
        err_bus.valid     <= 1'b1;
        err_bus.symbol    <= SYM_W'(deliver_symbol);
        err_bus.terr      <= TERR_W'($rtoi($floor(deliver_error * 4096.0 + 0.5)));
        err_bus.terr_ok   <= 1'b1;
        err_bus.cerr      <= '0;
        err_bus.cerr_ok   <= 1'b1;
        err_bus.energy    <= METRIC_W'(16'h4000);
        err_bus.ioff      <= '0;
        err_bus.ioff_ok   <= 1'b1;
        err_bus.phase     <= '0;
        err_bus.phase_ok  <= 1'b1;
        // Single path at the strongest path's position
        err_bus.prof_ok    <= 1'b1;
        err_bus.prof_first <= '0;
        err_bus.prof_last  <= '0;
        err_bus.coherent  <= '1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic configure();
    cfg_bus.cfg                 = '0;
    cfg_bus.cfg.enable          = 1'b1;
    cfg_bus.cfg.branch_en       = 2'b01;
    cfg_bus.cfg.if_word         = 32'h3000_0000;
    cfg_bus.cfg.loss_strobes    = 8'd4;
    cfg_bus.cfg.delay           = {12{2'd2}};
    cfg_bus.cfg.gain_acq        = '{t_kp: 16'd12288, t_kd: 16'd8192, c_kp: 16'd1024,
                                    c_ki: 16'd4096, r_k: 16'd8192};
    cfg_bus.cfg.gain_trk        = '{t_kp: 16'd8192, t_kd: 16'd4096, c_kp: 16'd512,
                                    c_ki: 16'd3072, r_k: 16'd1024};
    cfg_bus.cfg.lock.terr_thr   = 16'd8192;
    cfg_bus.cfg.lock.cerr_thr   = 16'd8192;
    cfg_bus.cfg.lock.energy_thr = 16'd5120;
    cfg_bus.cfg.lock.lock_count = 4'd2;
    cfg_bus.cfg.lock.loss_count = 4'd8;
    cfg_bus.pilot               = '0;
    cfg_bus.land                = 1'b0;
    cfg_bus.restart             = 1'b0;
    cfg_bus.tbl_data            = '0;
    acq_bus.confirmed           = 1'b0;
    acq_bus.change              = 1'b0;
    acq_bus.dropout             = 1'b0;
    acq_bus.mode                = mode_e'(mode_arg);
    acq_bus.guard               = guard_e'(guard_arg);
    acq_bus.frac_word           = '0;
    acq_bus.metric              = '0;
    acq_bus.pulse_valid         = 1'b0;
    acq_bus.pulse_lead          = '0;
    acq_bus.pulse_trail         = '0;
    sync_bus.mode               = mode_e'(mode_arg);
    sync_bus.guard              = guard_e'(guard_arg);
    sync_bus.acc                = '0;
    sync_bus.boundary           = 1'b0;
    sync_bus.symbol             = '0;
    sync_bus.shift_applied      = '0;
    sync_bus.step_applied       = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence and checks
  // ---------------------------------------------------------------------------
  int  failures;
  int  lock_window;
  real rate_want;

  always @(posedge clk) begin
    if (rst_n && stat_bus.ev_lock && lock_window < 0) begin
      lock_window <= window;
    end
  end

  initial begin
    real sum;
    real square;
    real mean;
    real rms;
    real rate_seen;
    real latency_worst;
    int  count;

    if (!$value$plusargs("mode=%d", mode_arg)) mode_arg = 0;
    if (!$value$plusargs("guard=%d", guard_arg)) guard_arg = 1;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 40;
    if (!$value$plusargs("settle=%d", settle)) settle = 20;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 20.0;
    if (!$value$plusargs("init=%f", initial_error)) initial_error = 3.0;
    if (!$value$plusargs("noise=%f", noise)) noise = 0.0;
    if (!$value$plusargs("step=%f", step_size)) step_size = 0.0;
    if (!$value$plusargs("step_symbol=%d", step_symbol)) step_symbol = -1;
    fft_n     = 2048 << mode_arg;
    guard_n   = fft_n >> (2 + guard_arg);
    eps       = ppm * 1e-6;
    rate_want = eps * 4294967296.0;
    tx_start  = 1000.0;
    tx_jump   = 0.0;
    adc_index = 0;
    failures  = 0;
    lock_window = -1;
    $display("drift: mode %0d guard %0d ppm %0.2f initial error %0.2f noise %0.3f", mode_arg + 1,
             guard_arg, ppm, initial_error, noise);

    configure();
    err_bus.valid = 1'b0;
    rst_n         = 1'b0;
    adc_run       = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    adc_run = 1'b1;

    // Filters fill, then acquisition confirms and the windows start
    repeat (2000 * 48) @(posedge clk);
    @(negedge clk);
    acq_bus.confirmed = 1'b1;
    @(negedge clk);
    acq_bus.confirmed = 1'b0;
    wait_left = 100;
    wg_state  = WG_WAIT;
    sync_bus.running = 1'b1;

    while (window < symbols) begin
      @(posedge clk);
      if (step_symbol >= 0 && window == step_symbol && tx_jump == 0.0) begin
        tx_jump = step_size;
      end
    end
    repeat (4) @(posedge clk);

    for (int n = 0; n < symbols; n++) begin
      $display("symbol %3d error %9.4f latency residue %8.4f", n, measured[n], latency[n]);
    end

    sum    = 0.0;
    square = 0.0;
    count  = 0;
    for (int n = symbols - settle; n < symbols; n++) begin
      sum    += measured[n];
      square += measured[n] * measured[n];
      count++;
    end
    mean      = sum / count;
    rms       = $sqrt(square / count);
    rate_seen = real'(ctl_bus.rate);
    $display("locked at window %0d, state %0d", lock_window, int'(stat_bus.state));
    $display("last %0d symbols: mean error %0.4f, RMS error %0.4f samples", count, mean, rms);
    $display("rate %0d against %0.1f (%0.2f%%)", ctl_bus.rate, rate_want,
             100.0 * (rate_seen - rate_want) / rate_want);

    if (lock_window < 0 || stat_bus.state != ST_LOCKED) begin
      $display("ERROR: not locked at the end");
      failures++;
    end
    if (rms > 0.0625) begin
      $display("ERROR: RMS error above 1/16 sample");
      failures++;
    end
    if ((rate_seen - rate_want) * (rate_seen - rate_want) > 0.0004 * rate_want * rate_want) begin
      $display("ERROR: rate more than 2%% from the clock offset");
      failures++;
    end
    // Before the rate is in place the tones see the drift inside the window and
    // read its middle, so only the settled windows are compared.
    latency_worst = 0.0;
    for (int n = symbols - settle; n < symbols; n++) begin
      if (latency[n] > latency_worst || -latency[n] > latency_worst) begin
        latency_worst = (latency[n] > 0.0) ? latency[n] : -latency[n];
      end
    end
    $display("down-converter latency: largest residue %0.4f sample against 4 P + 55 (last %0d)",
             latency_worst, settle);
    if (latency_worst > 0.02) begin
      $display("ERROR: window start differs from the specified latency by more than 0.02 sample");
      failures++;
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (60_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
