// =============================================================================
// tb_ddc.sv : jcs_ddc unit testbench with event log for the model
// =============================================================================
module tb_ddc;
  import jcs_pkg::*;

  localparam int MAX_SAMPLES = 1 << 20;
  localparam int RATE_20PPM = 85899;
  localparam int RATE_50PPM = 214748;
  localparam int WATCHDOG = 4_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.282 clk = !clk;

  jcs_cfg_if cfg ();
  jcs_ctl_if ctl ();
  jcs_sync_if sync ();
  jcs_fs_if fs ();

  logic [ADC_W-1:0] adc_data;
  logic             adc_valid;

  jcs_ddc #(
      .BRANCH(1)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .cfg      (cfg),
      .ctl      (ctl),
      .sync     (sync),
      .fs       (fs)
  );

  // ---------------------------------------------------------------------------
  // ADC bus-functional model
  // ---------------------------------------------------------------------------
  logic [ADC_W:0] samples        [MAX_SAMPLES];  // bit ADC_W marks a sample
  int             sample_count;
  int             sample_next;
  int             adc_period;
  int             adc_timer;
  int             skip_total;
  int             skip_done;
  int             override_total;
  int             override_done;
  int             override_timer;
  bit             adc_run;

  always @(posedge clk) begin
    adc_valid <= 1'b0;
    if (adc_run && sample_next < sample_count) begin
      if (override_done < override_total) begin
        override_done <= override_done + 1;
        adc_timer     <= override_timer;
      end else if (adc_timer <= 1) begin
        adc_timer <= adc_period;
        if (skip_done < skip_total) begin
          skip_done <= skip_done + 1;
        end else begin
          adc_valid   <= 1'b1;
          adc_data    <= samples[sample_next][ADC_W-1:0];
          sample_next <= sample_next + 1;
        end
      end else begin
        adc_timer <= adc_timer - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event log, every line carries the cycle in which the DUT samples it
  // ---------------------------------------------------------------------------
  int              log_fd;
  longint          cycle;
  jcs_cfg_t        cfg_seen;
  logic     [63:0] ctl_seen;
  logic            collecting_seen;
  logic     [ 1:0] health_seen;
  int              fs_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      $fdisplay(log_fd, "X %0d", cycle);
    end
    if (adc_valid) begin
      $fdisplay(log_fd, "A %0d %0d", cycle, $signed(adc_data));
    end
    if (cfg.cfg != cfg_seen || {ctl.nco_corr, ctl.rate, 8'd0} != ctl_seen
        || sync.collecting != collecting_seen) begin
      $fdisplay(log_fd, "C %0d %0d %0d %0d %0d %0d %0d", cycle, sync.collecting, $signed(
                                                                                     ctl.nco_corr),
                $signed(ctl.rate), cfg.cfg.if_word, cfg.cfg.branch_en[1], cfg.cfg.loss_strobes);
      cfg_seen        <= cfg.cfg;
      ctl_seen        <= {ctl.nco_corr, ctl.rate, 8'd0};
      collecting_seen <= sync.collecting;
    end
    if (sync.boundary) begin
      $fdisplay(log_fd, "B %0d %0d %0d", cycle, ctl.cmd_valid, $signed(ctl.step));
    end
    if (cfg.land) begin
      $fdisplay(log_fd, "L %0d", cycle);
    end
    if (cfg.restart) begin
      $fdisplay(log_fd, "R %0d", cycle);
    end
    // Outputs count from the first edge with reset applied
    if (u_dut.u_nco.phase_valid && cycle > 0) begin
      $fdisplay(log_fd, "P %0d %0d", cycle, u_dut.u_nco.phase);
    end
    if (fs.valid && cycle > 0) begin
      $fdisplay(log_fd, "F %0d %0d %0d", cycle, fs.i, fs.q);
      fs_count <= fs_count + 1;
    end
    if ({fs.active, fs.lost} != health_seen && cycle > 0) begin
      $fdisplay(log_fd, "M %0d %0d %0d", cycle, fs.active, fs.lost);
      health_seen <= {fs.active, fs.lost};
    end
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Driver tasks
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_outputs(input int count);
    int target;
    target = fs_count + count;
    while (fs_count < target) @(posedge clk);
  endtask

  task automatic boundary(input bit command, input int step);
    ctl.cmd_valid     <= command;
    ctl.step          <= STEP_W'(step);
    sync.boundary     <= 1'b1;
    sync.step_applied <= command ? STEP_W'(step) : '0;
    @(posedge clk);
    sync.boundary     <= 1'b0;
    sync.step_applied <= '0;
    ctl.cmd_valid     <= 1'b0;
  endtask

  task automatic land(input logic [NCO_W-1:0] if_word);
    jcs_cfg_t next;
    next         = cfg.cfg;
    next.if_word = if_word;
    cfg.cfg  <= next;
    cfg.land <= 1'b1;
    @(posedge clk);
    cfg.land <= 1'b0;
  endtask

  task automatic land_at_boundary(input logic [NCO_W-1:0] if_word);
    jcs_cfg_t next;
    next         = cfg.cfg;
    next.if_word = if_word;
    cfg.cfg       <= next;
    cfg.land      <= 1'b1;
    sync.boundary <= 1'b1;
    @(posedge clk);
    cfg.land      <= 1'b0;
    sync.boundary <= 1'b0;
  endtask

  task automatic enable_branch(input bit on);
    jcs_cfg_t next;
    next              = cfg.cfg;
    next.branch_en[1] = on;
    cfg.cfg <= next;
    @(posedge clk);
  endtask

  task automatic soft_restart();
    cfg.restart <= 1'b1;
    @(posedge clk);
    cfg.restart <= 1'b0;
  endtask

  task automatic set_loss(input int strobes);
    jcs_cfg_t next;
    next              = cfg.cfg;
    next.loss_strobes = 8'(strobes);
    cfg.cfg <= next;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic run_tone();
    adc_run <= 1'b1;
    while (sample_next < sample_count) @(posedge clk);
  endtask

  task automatic run_nco();
    adc_run <= 1'b1;

    // No window: corrections and retunes act at once
    repeat (12) begin
      wait_cycles(200 + $urandom_range(0, 300));
      ctl.nco_corr <= $signed(NCO_W'($urandom_range(0, 4_000_000))) - 32'sd2_000_000;
      if ($urandom_range(0, 2) == 0) begin
        wait_cycles($urandom_range(1, 40));
        land(32'h3000_0000 + NCO_W'($urandom_range(0, 2_000_000)) - 32'd1_000_000);
      end
    end

    // Windows: corrections wait for a boundary
    sync.collecting <= 1'b1;
    repeat (14) begin
      wait_cycles(300 + $urandom_range(0, 900));
      ctl.nco_corr <= $signed(NCO_W'($urandom_range(0, 4_000_000))) - 32'sd2_000_000;
      wait_cycles(300 + $urandom_range(0, 900));
      if ($urandom_range(0, 2) == 0) begin
        land_at_boundary(32'h3000_0000 + NCO_W'($urandom_range(0, 2_000_000)) - 32'd1_000_000);
      end else begin
        boundary(1'b0, 0);
      end
    end

    // A retune landing between boundaries waits for the next one
    land(32'h3001_0000);
    wait_cycles(700);
    boundary(1'b0, 0);
    wait_cycles(700);

    soft_restart();
    wait_cycles(3000);
    sync.collecting <= 1'b0;
    wait_cycles(2000);
  endtask

  task automatic run_farrow();
    int rates[5] = '{0, RATE_20PPM, -RATE_20PPM, RATE_50PPM, -RATE_50PPM};
    int steps[16] = '{
        1,
        -1,
        7,
        -7,
        255,
        -300,
        1023,
        -1024,
        1025,
        -1500,
        2047,
        -2048,
        3000,
        -3333,
        4095,
        -4096
    };
    adc_run <= 1'b1;
    sync.collecting <= 1'b1;
    wait_outputs(8);

    // Rate-driven crossings from a known fraction after a restart
    for (int pass = 0; pass < 4; pass++) begin
      soft_restart();
      wait_outputs(6);
      ctl.rate <= RATE_W'(rates[pass+1]);
      boundary(1'b1, (rates[pass+1] > 0) ? -1 : 1);
      wait_outputs(40);
    end

    // Steps of every size at both rates and directions
    for (int index = 0; index < 48; index++) begin
      ctl.rate <= RATE_W'(rates[$urandom_range(0, 4)]);
      boundary(1'b1, (index < 16) ? steps[index] : $urandom_range(0, 8191) - 4096);
      wait_outputs(5 + $urandom_range(0, 30));
    end

    // Commands without cmd_valid and rate changes outside windows
    boundary(1'b0, 2000);
    wait_outputs(10);
    sync.collecting <= 1'b0;
    ctl.rate <= RATE_W'(-RATE_50PPM);
    wait_outputs(10);
    ctl.rate <= RATE_W'(RATE_50PPM);
    wait_outputs(10);
  endtask

  task automatic run_reset();
    adc_run <= 1'b1;
    sync.collecting <= 1'b1;
    ctl.rate <= RATE_W'(RATE_20PPM);
    wait_outputs(20);
    boundary(1'b1, 1500);
    wait_outputs(30);

    // Reset in mid-traffic, released on an ADC strobe with a boundary waiting
    @(posedge adc_valid);
    wait_cycles(3);
    rst_n <= 1'b0;
    wait_cycles(39);
    rst_n <= 1'b1;
    ctl.rate <= RATE_W'(-RATE_50PPM);
    boundary(1'b1, -700);
    wait_outputs(60);

    // Soft restart in mid-traffic with a strobe and a command in the first
    // cycle after it, then with a strobe in the cycle of the pulse
    @(posedge adc_valid);
    wait_cycles(5);
    soft_restart();
    boundary(1'b1, 900);
    wait_outputs(60);
    @(posedge adc_valid);
    wait_cycles(6);
    soft_restart();
    wait_outputs(40);

    // Soft restart and reset together
    rst_n <= 1'b0;
    cfg.restart <= 1'b1;
    wait_cycles(4);
    cfg.restart <= 1'b0;
    rst_n <= 1'b1;
    wait_outputs(40);
  endtask

  task automatic run_monitor();
    adc_run <= 1'b1;
    set_loss(3);
    wait_outputs(30);

    // Single and double misses, then early and late strobes
    skip_total += 1;
    wait_outputs(20);
    skip_total += 2;
    wait_outputs(20);
    @(posedge adc_valid);
    override_timer = 3;
    override_total++;
    wait_outputs(20);
    @(posedge adc_valid);
    override_timer = 7;
    override_total++;
    wait_outputs(20);
    @(posedge adc_valid);
    override_timer = 8;
    override_total++;
    wait_outputs(20);

    // Three misses lose the branch until it is disabled and enabled again
    skip_total += 3;
    wait_cycles(2000);
    enable_branch(1'b0);
    wait_cycles(1000);
    enable_branch(1'b1);
    wait_outputs(20);

    // A disabled branch delivers nothing, a zero limit acts as one
    enable_branch(1'b0);
    wait_cycles(2000);
    enable_branch(1'b1);
    set_loss(0);
    wait_outputs(20);
    skip_total += 1;
    wait_cycles(2000);
    enable_branch(1'b0);
    set_loss(3);
    enable_branch(1'b1);
    wait_outputs(20);

    // Strobes stop for good
    adc_run <= 1'b0;
    wait_cycles(500);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    string stim_file;
    string log_file;
    jcs_cfg_t start;
    int seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "tone";
    if (!$value$plusargs("stim=%s", stim_file)) $fatal(1, "no +stim file");
    if (!$value$plusargs("log=%s", log_file)) $fatal(1, "no +log file");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    sample_count = 0;
    for (int index = 0; index < MAX_SAMPLES; index++) samples[index] = '0;
    $readmemh(stim_file, samples);
    while (sample_count < MAX_SAMPLES && samples[sample_count][ADC_W]) begin
      sample_count++;
    end
    log_fd = $fopen(log_file, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_file);

    start              = '0;
    start.enable       = 1'b1;
    start.branch_en    = 2'b11;
    start.if_word      = 32'h3000_0000;
    start.loss_strobes = 8'd4;
    cfg.cfg            = start;
    cfg.pilot          = '0;
    cfg.land           = 1'b0;
    cfg.restart        = 1'b0;
    ctl.state          = ST_SEARCH;
    ctl.nco_corr       = '0;
    ctl.rate           = '0;
    ctl.cmd_valid      = 1'b0;
    ctl.shift          = '0;
    ctl.step           = '0;
    ctl.r              = '0;
    ctl.sp_phase       = '0;
    ctl.sp_phase_ok    = 1'b0;
    sync.running       = 1'b0;
    sync.collecting    = 1'b0;
    sync.boundary      = 1'b0;
    sync.symbol        = '0;
    sync.mode          = MODE_3;
    sync.guard         = GUARD_1_8;
    sync.shift_applied = '0;
    sync.step_applied  = '0;
    sync.acc           = '0;
    cfg_seen           = start;
    ctl_seen           = '0;
    collecting_seen    = 1'b0;
    health_seen        = '0;
    cycle              = 0;
    fs_count           = 0;
    adc_valid          = 1'b0;
    adc_data           = '0;
    adc_run            = 1'b0;
    adc_period         = 6;
    adc_timer          = 1;
    skip_total         = 0;
    skip_done          = 0;
    override_total     = 0;
    override_done      = 0;
    override_timer     = 6;
    sample_next        = 0;

    $fdisplay(log_fd, "C 0 0 0 0 %0d 1 4", start.if_word);
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    case (test_name)
      "tone":    run_tone();
      "nco":     run_nco();
      "farrow":  run_farrow();
      "reset":   run_reset();
      "monitor": run_monitor();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(400);
    $fdisplay(log_fd, "E %0d", cycle);
    $fclose(log_fd);
    $display("tb_ddc: %s done after %0d cycles, %0d samples in, %0d out", test_name, cycle,
             sample_next, fs_count);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG);
    $fatal(1, "tb_ddc: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
