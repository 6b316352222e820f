// =============================================================================
// tb_top.sv : top-level testbench of jcs_ofdm
// =============================================================================

module tb_top
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
);

  // ---------------------------------------------------------------------------
  // Register map (sw/jcs_regs.h)
  // ---------------------------------------------------------------------------
  localparam logic [PADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [PADDR_W-1:0] REG_CMD = 12'h004;
  localparam logic [PADDR_W-1:0] REG_IF_WORD = 12'h010;
  localparam logic [PADDR_W-1:0] REG_PILOT = 12'h040;
  localparam logic [PADDR_W-1:0] REG_LFSR_POLY = 12'h044;
  localparam logic [PADDR_W-1:0] REG_CP_LEN = 12'h048;
  localparam logic [PADDR_W-1:0] REG_SEEDS = 12'h400;
  localparam logic [PADDR_W-1:0] REG_GAIN_ACQ = 12'h100;
  localparam logic [PADDR_W-1:0] REG_GAIN_TRK = 12'h110;
  localparam logic [PADDR_W-1:0] REG_DELAY = 12'h120;
  localparam logic [PADDR_W-1:0] REG_LOCK_ERR = 12'h130;
  localparam logic [PADDR_W-1:0] REG_LOCK_PATTERN = 12'h134;
  localparam logic [PADDR_W-1:0] REG_GUARD_CENTER = 12'h144;
  localparam logic [PADDR_W-1:0] REG_SYNC_STATUS = 12'h200;
  localparam logic [PADDR_W-1:0] REG_TABLE = 12'h800;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_BRANCH = 4;
  localparam int CMD_COMMIT = 0;
  localparam int CMD_RESTART = 1;
  localparam int PILOT_WORDS = 494;
  localparam int SEED_WORD = 4;
  localparam int CP_LEN_WORD = SEED_WORD + 3 * NUM_SEGMENTS;
  localparam int TABLE_WORD = CP_LEN_WORD + 3;

  // Loop settings of the loop specification, written in every test so that the
  // design and the model run the same gains whatever the reset values are.
  localparam logic [31:0] GAIN_ACQ_T = {16'd8192, 16'd12288};
  localparam logic [31:0] GAIN_ACQ_C = {16'd4096, 16'd1024};
  localparam logic [31:0] GAIN_ACQ_R = 32'd8192;
  localparam logic [31:0] GAIN_TRK_T = {16'd4096, 16'd8192};
  localparam logic [31:0] GAIN_TRK_C = {16'd3072, 16'd512};
  localparam logic [31:0] GAIN_TRK_R = 32'd1024;
  localparam logic [31:0] LOCK_ERR = {16'd8192, 16'd8192};
  localparam logic [31:0] LOCK_PATTERN = {4'd0, 4'd8, 4'd0, 4'd2, 16'd5120};
  localparam logic [31:0] LOCK_ERR_OPEN = 32'hFFFF_FFFF;
  localparam logic [31:0] GC_THRESHOLD = 32'd16;

  // ---------------------------------------------------------------------------
  // Clock, reset and ADC cadence
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic tick;
  int   cadence;

  initial clk = 1'b0;
  always #1.2817 clk = ~clk;

  always_ff @(posedge clk) begin
    cadence <= (cadence >= 5 || cadence < 0) ? 0 : cadence + 1;
  end
  assign tick = (cadence == 0);

  // ---------------------------------------------------------------------------
  // Device and bus-functional models
  // ---------------------------------------------------------------------------
  logic [ BRANCHES-1:0][ADC_W-1:0] adc_data;
  logic [ BRANCHES-1:0]            adc_valid;
  logic [  TDATA_W-1:0]            m_axis_tdata;
  logic [  TUSER_W-1:0]            m_axis_tuser;
  logic                            m_axis_tlast;
  logic                            m_axis_tvalid;
  logic                            m_axis_tready;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [  PADDR_W-1:0]            paddr;
  logic [  PDATA_W-1:0]            pwdata;
  logic [PDATA_W/8-1:0]            pstrb;
  logic [  PDATA_W-1:0]            prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  for (genvar b = 0; b < BRANCHES; b++) begin : g_adc
    jcs_adc_bfm u_adc (
        .clk  (clk),
        .rst_n(rst_n),
        .tick (tick),
        .data (adc_data[b]),
        .valid(adc_valid[b])
    );
  end

  // Signal loss replaces the samples by zero, or by noise of +loss_noise LSB
  // RMS, and keeps the strobes.
  logic [BRANCHES-1:0][ADC_W-1:0] adc_line;
  logic [BRANCHES-1:0][ADC_W-1:0] loss_sample;
  longint                         silent;
  int                             loss_noise;

  assign adc_line = (silent > 0) ? loss_sample : adc_data;

  // Sum of four uniform draws, each over +/-0.866 RMS
  initial if (!$value$plusargs("loss_noise=%d", loss_noise)) loss_noise = 0;

  always @(posedge clk) begin
    int half;
    int sum;
    half = (loss_noise * 866) / 1000;
    if (silent > 0 && half > 0) begin
      for (int b = 0; b < BRANCHES; b++) begin
        sum = 0;
        for (int k = 0; k < 4; k++) sum += int'($urandom_range(2 * half, 0)) - half;
        if (sum > 2047) sum = 2047;
        if (sum < -2048) sum = -2048;
        loss_sample[b] <= ADC_W'(sum);
      end
    end else begin
      loss_sample <= '0;
    end
  end

  jcs_ofdm #(
      .BRANCHES(BRANCHES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_data     (adc_line),
      .adc_valid    (adc_valid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  jcs_apb_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  jcs_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tlast (m_axis_tlast),
      .tready(m_axis_tready)
  );

  jcs_scoreboard u_score (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  // ---------------------------------------------------------------------------
  // Window timing against the Farrow position
  // ---------------------------------------------------------------------------
  logic [BRANCHES-1:0]       farrow_in_valid;
  logic [BRANCHES-1:0]       farrow_out_valid;
  logic [BRANCHES-1:0][15:0] farrow_mu;
  logic [BRANCHES-1:0][15:0] farrow_i;
  logic [BRANCHES-1:0][15:0] farrow_q;
  logic [BRANCHES-1:0][31:0] adc_next;

  for (genvar b = 0; b < BRANCHES; b++) begin : g_farrow
    assign farrow_in_valid[b]  = dut.g_branch[b].u_ddc.u_farrow.in_valid;
    assign farrow_out_valid[b] = dut.g_branch[b].u_ddc.u_farrow.out_valid;
    assign farrow_mu[b]        = dut.g_branch[b].u_ddc.u_farrow.mu;
    assign farrow_i[b]         = dut.g_branch[b].u_ddc.u_farrow.out_i;
    assign farrow_q[b]         = dut.g_branch[b].u_ddc.u_farrow.out_q;
    assign adc_next[b]         = (b == 0) ? g_adc[0].u_adc.next : g_adc[BRANCHES-1].u_adc.next;
  end

  jcs_timing_mon #(
      .BRANCHES(BRANCHES)
  ) u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (dut.cfg_bus.restart),
      .adc_valid       (adc_valid),
      .adc_next        (adc_next),
      .farrow_in_valid (farrow_in_valid),
      .farrow_out_valid(farrow_out_valid),
      .farrow_mu       (farrow_mu),
      .farrow_i        (farrow_i),
      .farrow_q        (farrow_q),
      .win_valid       (dut.win_bus.valid),
      .win_first       (dut.win_bus.first),
      .win_branch      (dut.win_bus.branch),
      .win_desc        (dut.win_bus.desc),
      .state           (dut.ctl_bus.state),
      .guard_offset    (dut.ctl_bus.r)
  );

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  longint cycles;
  longint max_cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (max_cycles > 0 && cycles > max_cycles) begin
      $error("watchdog: %0d cycles without the end of the test", max_cycles);
      $display("SIM CHECKS FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration tasks
  // ---------------------------------------------------------------------------
  logic [15:0] pilot_words[PILOT_WORDS];
  int          pilot_shift_force;

  task automatic load_pilots(input string path);
    $readmemh(path, pilot_words);
    if ($isunknown(pilot_words[PILOT_WORDS-1])) $fatal(1, "tb: short pilot file %s", path);
  endtask

  // A nonzero pilot_shift_force replaces the pilot shift of the file (+wrong_shift).
  task automatic write_pilots();
    logic [3:0] shift;
    shift = (pilot_shift_force > 0) ? 4'(pilot_shift_force) : 4'(pilot_words[1]);
    u_apb.write(REG_PILOT, {4'd0, 12'(pilot_words[3]), 4'd0, shift, 3'd0, 5'(pilot_words[0])});
    u_apb.write(REG_LFSR_POLY, 32'(pilot_words[2]));
    for (int m = 0; m < 3; m++)
      for (int s = 0; s < NUM_SEGMENTS; s++)
        u_apb.write(REG_SEEDS + PADDR_W'(64 * m + 4 * s),
                    32'(pilot_words[SEED_WORD+NUM_SEGMENTS*m+s]));
    for (int m = 0; m < 3; m++)
      u_apb.write(REG_CP_LEN + PADDR_W'(4 * m), 32'(pilot_words[CP_LEN_WORD+m]));
    for (int a = 0; a < CP_BANK_WORDS; a++)
      u_apb.write(REG_TABLE + PADDR_W'(4 * a), 32'(pilot_words[TABLE_WORD+a]));
  endtask

  // With hold set, the timing gains (t_kp, t_kd, r_k) are zero in both sets and
  // the lock thresholds are open, so the window stays where acquisition put it.
  // The carrier loop keeps its gains.
  // +no_rate clears t_kd in both sets, so phase steps alone follow a drift.
  task automatic write_loops();
    logic [31:0] timing_mask;
    logic [31:0] rate_mask;
    timing_mask = (hold != 0) ? 32'h0 : 32'hFFFF_FFFF;
    rate_mask   = $test$plusargs("no_rate") ? 32'h0000_FFFF : 32'hFFFF_FFFF;
    u_apb.write(REG_GAIN_ACQ, GAIN_ACQ_T & timing_mask & rate_mask);
    u_apb.write(REG_GAIN_ACQ + 4, GAIN_ACQ_C);
    u_apb.write(REG_GAIN_ACQ + 8, GAIN_ACQ_R & timing_mask);
    u_apb.write(REG_GAIN_TRK, GAIN_TRK_T & timing_mask & rate_mask);
    u_apb.write(REG_GAIN_TRK + 4, GAIN_TRK_C);
    u_apb.write(REG_GAIN_TRK + 8, GAIN_TRK_R & timing_mask);
    u_apb.write(REG_LOCK_ERR, (hold != 0) ? LOCK_ERR_OPEN : LOCK_ERR);
    u_apb.write(REG_LOCK_PATTERN, LOCK_PATTERN);
    u_apb.write(REG_GUARD_CENTER, GC_THRESHOLD);
  endtask

  // Reset values of the loop fields as the loop specification lists them
  task automatic check_loop_reset();
    u_apb.read_expect(REG_GAIN_ACQ, GAIN_ACQ_T);
    u_apb.read_expect(REG_GAIN_ACQ + 4, GAIN_ACQ_C);
    u_apb.read_expect(REG_GAIN_ACQ + 8, GAIN_ACQ_R);
    u_apb.read_expect(REG_GAIN_TRK, GAIN_TRK_T);
    u_apb.read_expect(REG_GAIN_TRK + 4, GAIN_TRK_C);
    u_apb.read_expect(REG_GAIN_TRK + 8, GAIN_TRK_R);
    u_apb.read_expect(REG_DELAY, 32'h00AA_AAAA);
    u_apb.read_expect(REG_LOCK_ERR, LOCK_ERR);
    u_apb.read_expect(REG_LOCK_PATTERN, LOCK_PATTERN);
  endtask

  task automatic commit();
    u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  endtask

  task automatic configure();
    write_pilots();
    u_apb.write(REG_IF_WORD, 32'h3000_0000);
    write_loops();
    u_apb.write(REG_CTRL, 32'(1 << CTRL_ENABLE) | 32'(((1 << BRANCHES) - 1) << CTRL_BRANCH));
    commit();
  endtask

  // ---------------------------------------------------------------------------
  // Reset and soft restart in mid-traffic
  // ---------------------------------------------------------------------------
  // Each one is applied while a packet is on the stream, and an APB access
  // starts in the first cycle after it ends.
  task automatic reset_sequence();
    logic   [PDATA_W-1:0] status;
    longint               seen;

    seen = u_sink.packets;
    wait (u_sink.packets >= seen + 2);
    wait (m_axis_tvalid);
    repeat ($urandom_range(200, 1)) @(posedge clk);
    $display("tb: reset in mid-traffic at cycle %0d", cycles);
    #0.1 rst_n = 1'b0;
    u_score.new_run(1'b1);
    repeat ($urandom_range(12, 1)) @(posedge clk);
    #0.1 rst_n = 1'b1;
    u_apb.read(REG_SYNC_STATUS, status);
    $display("tb: status 0x%08h in the first access after reset", status);
    check_loop_reset();
    configure();

    seen = u_sink.packets;
    wait (u_sink.packets >= seen + 2);
    wait (m_axis_tvalid);
    repeat ($urandom_range(200, 1)) @(posedge clk);
    $display("tb: soft restart in mid-traffic at cycle %0d", cycles);
    u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
    u_score.new_run(1'b0);
    u_apb.read(REG_SYNC_STATUS, status);
    $display("tb: status 0x%08h in the first access after the restart", status);
  endtask

  // ---------------------------------------------------------------------------
  // Loss of the second branch in the middle of a window
  // ---------------------------------------------------------------------------
  int unsigned dropped_symbol;
  bit          drop_checked;

  task automatic branch_drop_sequence();
    longint seen;
    seen = u_sink.packets;
    wait (u_sink.packets >= seen + 3);
    wait (dut.win_bus.valid && dut.win_bus.first);
    repeat ($urandom_range(40000, 1000)) @(posedge clk);
    dropped_symbol = 32'(dut.win_bus.desc.symbol);
    $display("tb: branch %0d stops in window %0d at cycle %0d", BRANCHES - 1, dropped_symbol,
             cycles);
    g_adc[BRANCHES-1].u_adc.mute(-1);
  endtask

  // The symbol in progress must leave flagged, from the remaining branch.
  always @(posedge clk) begin
    if (test_name == "top_d_branch_drop" && !drop_checked && dropped_symbol != 0
        && m_axis_tvalid && m_axis_tready && m_axis_tuser[SYM_W-1:0] == SYM_W'(dropped_symbol)) begin
      drop_checked <= 1'b1;
      if (!m_axis_tuser[TUSER_W-1]) begin
        $error("tb: symbol %0d in progress at the branch loss is not flagged", dropped_symbol);
        branch_errors++;
      end
    end
  end

  int unsigned branch_errors;

  // ---------------------------------------------------------------------------
  // Synchronization trace
  // ---------------------------------------------------------------------------
  // +sync_trace prints every acquisition result and every pilot record with
  // the state it arrives in, for the diagnosis of the corner cases.
  bit sync_trace;

  initial sync_trace = $test$plusargs("sync_trace");

  always @(posedge clk) begin
    if (sync_trace && rst_n) begin
      if (dut.acq_bus.confirmed || dut.acq_bus.change)
        $display("sync: %s mode %0d guard %0d frac_word %0d at ADC sample %0d",
                 dut.acq_bus.confirmed ? "confirmed" : "change", int'(dut.acq_bus.mode),
                 int'(dut.acq_bus.guard), int'(dut.acq_bus.frac_word), dut.u_top_chk.strobes);
      if (dut.err_bus.valid)
        $display("sync: record %0d state %0d terr %0d/%0b cerr %0d/%0b energy %0d ioff %0d/%0b phase %0d/%0b prof %0b %0d %0d",
                 int'(dut.err_bus.symbol), int'(dut.ctl_bus.state), int'(dut.err_bus.terr),
                 dut.err_bus.terr_ok, int'(dut.err_bus.cerr), dut.err_bus.cerr_ok,
                 int'(dut.err_bus.energy), int'(dut.err_bus.ioff), dut.err_bus.ioff_ok,
                 int'(dut.err_bus.phase), dut.err_bus.phase_ok, dut.err_bus.prof_ok,
                 int'(dut.err_bus.prof_first), int'(dut.err_bus.prof_last));
    end
  end

  // ---------------------------------------------------------------------------
  // Signal loss or guard change keyed to a synchronization state
  // ---------------------------------------------------------------------------
  // +event=loss silences the input for +loss_samples ADC samples, and
  // +event=jump moves the ADC file to +change_sample, where the guard changes.
  // Either one happens in the first cycle the design is in +event_state.
  string  event_kind;
  int     event_state;
  longint loss_samples;
  longint change_sample;

  always @(posedge clk) begin
    if (silent > 0 && adc_valid[0]) silent <= silent - 1;
  end

  task automatic state_event();
    if (!$value$plusargs("event=%s", event_kind)) return;
    if (!$value$plusargs("event_state=%d", event_state)) $fatal(1, "tb: +event_state missing");
    if (!$value$plusargs("loss_samples=%d", loss_samples)) loss_samples = 0;
    if (!$value$plusargs("change_sample=%d", change_sample)) change_sample = -1;
    wait (dut.ctl_bus.state == sync_state_e'(event_state));
    @(negedge clk);
    $display("tb: event %s in state %0d at ADC sample %0d", event_kind, event_state,
             dut.u_top_chk.strobes);
    if (event_kind == "loss") begin
      silent <= loss_samples;
      fork
        begin
          @(posedge clk);
          wait (silent == 0);
          $display("tb: signal back at ADC sample %0d", dut.u_top_chk.strobes);
        end
      join_none
    end else if (event_kind == "jump") begin
      if (change_sample < longint'(g_adc[0].u_adc.next))
        $fatal(1, "tb: guard change at %0d is already behind", change_sample);
      for (int b = 0; b < BRANCHES; b++) begin
        if (b == 0) g_adc[0].u_adc.next <= 32'(change_sample);
        else g_adc[BRANCHES-1].u_adc.next <= 32'(change_sample);
      end
    end else begin
      $fatal(1, "tb: unknown event %s", event_kind);
    end
    u_score.new_run(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // End of the stimulus
  // ---------------------------------------------------------------------------
  // +end_after_lock=<n> stops the ADC files at the n-th window after LOCKED and
  // ends the run as soon as every window taken has left the stream, so a lock
  // time test costs no more than its lock. Without it the whole file is played
  // and the pipeline drains for three symbol periods.
  int     end_after_lock;
  longint locked_windows;

  always @(posedge clk) begin
    if (!rst_n) locked_windows <= 0;
    else if (dut.ctl_bus.state == ST_LOCKED && dut.win_bus.valid && dut.win_bus.first
             && dut.win_bus.branch == 0)
      locked_windows <= locked_windows + 1;
  end

  function automatic bit drained();
    return dut.u_top_chk.entered == dut.u_top_chk.delivered + dut.u_top_chk.dropped
        && !m_axis_tvalid;
  endfunction

  task automatic run_stimulus();
    if (end_after_lock <= 0) begin
      wait (g_adc[0].u_adc.done);
      repeat (int'(drain)) @(posedge clk);
      return;
    end
    wait (g_adc[0].u_adc.done || locked_windows >= longint'(end_after_lock));
    if (!g_adc[0].u_adc.done) begin
      $display("tb: ADC files stopped %0d windows after LOCKED at cycle %0d", end_after_lock,
               cycles);
      for (int b = 0; b < BRANCHES; b++) begin
        if (b == 0) g_adc[0].u_adc.stop();
        else g_adc[BRANCHES-1].u_adc.stop();
      end
    end

    // Samples still in the down-converter may complete one more window
    repeat (48 * 256) @(posedge clk);
    for (longint waited = 0; waited < drain && !drained(); waited += 100)
      repeat (100) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  string       test_name;
  string       path;
  int          hold;
  int          mode;
  int          guard;
  int          ready_percent;
  int          hold_low;
  int          hold_low_at;
  int          min_packets;
  int          reset_cycles;
  longint      drain;
  int          failures;

`include "dv/tb/jcs_tb_extra.svh"
`include "dv/tb/jcs_tb_events.svh"
`include "dv/tb/jcs_tb_restart.svh"

  initial begin
    cycles         = 0;
    rst_n          = 1'b0;
    silent         <= 0;
    dropped_symbol = 0;
    drop_checked   = 1'b0;
    branch_errors  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "run";
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (!$value$plusargs("mode=%d", mode)) mode = 2;
    if (!$value$plusargs("guard=%d", guard)) guard = 1;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("hold_low=%d", hold_low)) hold_low = 0;
    if (!$value$plusargs("hold_low_at=%d", hold_low_at)) hold_low_at = 2;
    if (!$value$plusargs("min_packets=%d", min_packets)) min_packets = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("end_after_lock=%d", end_after_lock)) end_after_lock = 0;
    if (!$value$plusargs("wrong_shift=%d", pilot_shift_force)) pilot_shift_force = 0;
    drain = 3 * 48 *
        (longint'(fft_size(mode_e'(mode))) + longint'(guard_len(mode_e'(mode), guard_e'(guard))));

    // Stimulus
    if (!$value$plusargs("adc0=%s", path)) $fatal(1, "tb: +adc0 missing");
    g_adc[0].u_adc.load(path);
    if (BRANCHES > 1) begin
      if (!$value$plusargs("adc1=%s", path)) $fatal(1, "tb: +adc1 missing");
      g_adc[BRANCHES-1].u_adc.load(path);
    end
    if ($value$plusargs("expected=%s", path)) begin
      string dump;
      if (!$value$plusargs("stream=%s", dump)) dump = "";
      u_score.load(path, dump);
    end
    if (!$value$plusargs("pilots=%s", path)) path = "dv/tests/cases/pilot_default.hex";
    load_pilots(path);
    if (max_cycles == 0)
      max_cycles = 6 * longint'(g_adc[0].u_adc.samples.size()) * 5 / 4 + 2 * drain + 100000;

    // Reset of random length
    reset_cycles = $urandom_range(20, 4);
    repeat (reset_cycles) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // Configuration
    u_sink.set_ready_percent(ready_percent);
    configure();
    $display("tb: %s configured after %0d cycles", test_name, cycles);

    // Run the stimulus
    for (int b = 0; b < BRANCHES; b++) begin
      if (b == 0) g_adc[0].u_adc.start();
      else g_adc[BRANCHES-1].u_adc.start();
    end
    fork
      begin
        if (hold_low > 0) begin
          wait (u_sink.packets >= longint'(hold_low_at));
          if ($test$plusargs("hold_low_mid")) begin
            wait (m_axis_tvalid);
            repeat ($urandom_range(1000, 100)) @(posedge clk);
          end
          $display("tb: TREADY held low for %0d cycles from cycle %0d, packet %0d %s", hold_low,
                   cycles, u_sink.packets, m_axis_tvalid ? "in progress" : "not started");
          u_sink.hold_low(hold_low);
        end
      end
    join_none
    if (test_name == "top_reset") reset_sequence();
    if (test_name == "top_d_branch_drop") branch_drop_sequence();
    fork
      state_event();
    join_none
    extra_sequences();
    events_sequences();
    fork
      window_restart_sequence();
    join_none
    run_stimulus();

    // Checks
    u_score.report(min_packets);
    dut.u_top_chk.final_check();
    extra_report();
    events_report();
    restart_report();
    failures = u_apb.errors + u_score.errors + dut.u_top_chk.errors + branch_errors
        + u_timing.errors + extra_errors + events_errors + restart_errors;
    if (test_name == "top_d_branch_drop" && !drop_checked) begin
      $error("tb: the symbol in progress at the branch loss never left the stream");
      failures++;
    end
    $display("tb: %0d APB, %0d scoreboard, %0d checker, %0d timing monitor errors",
             u_apb.errors, u_score.errors, dut.u_top_chk.errors, u_timing.errors);
    if (failures == 0) $display("SIM CHECKS PASSED %s", test_name);
    else $display("SIM CHECKS FAILED %s", test_name);
    $finish;
  end

endmodule
