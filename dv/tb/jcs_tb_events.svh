// =============================================================================
// jcs_tb_events.svh : interrupt handler, state-keyed commits and stress
// =============================================================================
// Included inside tb_top after jcs_tb_extra.svh, whose registers and commit
// tasks it uses.

int unsigned events_errors;

localparam int IRQ_BITS = 8;
localparam int IRQ_OVERRUN = 7;
// ADC samples of a mode 1 symbol at guard 1/8, the pair of the stress run
localparam int SYMBOL_SAMPLES = 8 * (2048 + 256);

// -----------------------------------------------------------------------------
// Interrupt handler (+irq_handler)
// -----------------------------------------------------------------------------
// Every interrupt is enabled. On irq the handler reads IRQ_RAW, writes the
// raised bits back and reads again, so each bit must be clear after its W1C
// and irq must fall. +irq_expect=<hex> names the bits that must have been
// raised and cleared by the end of the run, and an FFT overrun is an error.
int unsigned irq_raised  [IRQ_BITS];
int unsigned irq_cleared [IRQ_BITS];
bit          irq_running;

task automatic irq_handler();
  logic [PDATA_W-1:0] raw;
  logic [PDATA_W-1:0] after;
  if (!$test$plusargs("irq_handler")) return;
  irq_running = 1'b1;
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_00FF);
  forever begin
    @(posedge clk iff (rst_n && irq));
    u_apb.read(REG_IRQ_RAW, raw);
    if (raw[IRQ_BITS-1:0] == '0) begin
      $display("tb: ERROR irq high with IRQ_RAW clear at cycle %0d", cycles);
      events_errors++;
      repeat (8) @(posedge clk);
      continue;
    end
    u_apb.write(REG_IRQ_RAW, raw);
    u_apb.read(REG_IRQ_RAW, after);
    for (int i = 0; i < IRQ_BITS; i++) begin
      if (!raw[i]) continue;
      irq_raised[i]++;
      if (!after[i]) begin
        irq_cleared[i]++;
      end else begin
        $display("tb: ERROR IRQ_RAW bit %0d still set after its W1C at cycle %0d", i, cycles);
        events_errors++;
      end
    end
    $display("tb: irq 0x%02h taken and cleared at cycle %0d, state %0d", raw[IRQ_BITS-1:0],
             cycles, int'(dut.ctl_bus.state));

    // irq is IRQ_STATUS taken through one register
    repeat (2) @(posedge clk);
    if (irq) begin
      u_apb.read(REG_IRQ_RAW, after);
      if (after[IRQ_BITS-1:0] == '0) begin
        $display("tb: ERROR irq still high with IRQ_RAW clear at cycle %0d", cycles);
        events_errors++;
      end
    end
  end
endtask

task automatic irq_report();
  logic [IRQ_BITS-1:0] expected;
  if (!irq_running) return;
  for (int i = 0; i < IRQ_BITS; i++)
    $display("tb: IRQ_RAW bit %0d raised %0d times, cleared %0d times", i, irq_raised[i],
             irq_cleared[i]);
  if (irq_raised[IRQ_OVERRUN] > 0) begin
    $display("tb: ERROR FFT overrun, which the schedule of fft.rst excludes in operation");
    events_errors++;
  end
  if (!$value$plusargs("irq_expect=%h", expected)) expected = '0;
  for (int i = 0; i < IRQ_BITS; i++) begin
    if (expected[i] && (irq_raised[i] == 0 || irq_cleared[i] == 0)) begin
      $display("tb: ERROR IRQ_RAW bit %0d was not raised and cleared", i);
      events_errors++;
    end
  end
endtask

// -----------------------------------------------------------------------------
// Change of every commit kind
// -----------------------------------------------------------------------------
// Kinds as in +changes: 0 gain set, 1 IF word, 2 pilots and tables, 3 branch
// enables, 4 CSI scale. Kind 5 changes all of them with small steps: the
// tracking r_k and the IF word by one LSB, the pilot parameters and tables
// written again with their values, the enable of branch 1 (no effect in
// variant S) and the CSI scale by one.
task automatic write_change(input int kind, input logic [31:0] value);
  logic [PDATA_W-1:0] word;
  case (kind)
    0: begin
      u_apb.read(REG_CTRL, word);
      word[9:8] = value[1:0];
      u_apb.write(REG_CTRL, word);
    end
    1: begin
      u_apb.read(REG_IF_WORD, word);
      u_apb.write(REG_IF_WORD, word + value);
    end
    2: write_pilots();
    3: begin
      u_apb.read(REG_CTRL, word);
      word[CTRL_BRANCH+:2] = value[1:0];
      u_apb.write(REG_CTRL, word);
    end
    4: u_apb.write(REG_CSI_SCALE, value);
    default: begin
      u_apb.read(REG_GAIN_TRK + 8, word);
      u_apb.write(REG_GAIN_TRK + 8, word ^ 32'd1);
      u_apb.read(REG_IF_WORD, word);
      u_apb.write(REG_IF_WORD, word ^ 32'd1);
      write_pilots();
      u_apb.read(REG_CTRL, word);
      u_apb.write(REG_CTRL, word ^ (32'd1 << (CTRL_BRANCH + 1)));
      u_apb.read(REG_CSI_SCALE, word);
      u_apb.write(REG_CSI_SCALE, word ^ 32'd1);
    end
  endcase
endtask

// A commit must land within four symbol periods of its request, because it
// waits for one boundary or, without windows, for the drain of a bank.
task automatic wait_landed(input string what);
  logic   [PDATA_W-1:0] status;
  longint               asked;
  asked = cycles;
  do begin
    repeat (200) @(posedge clk);
    u_apb.read(REG_CFG_STATUS, status);
  end while (status[16] && cycles < asked + 4 * drain / 3);
  if (status[16]) begin
    $display("tb: ERROR %s still pending %0d cycles after the request", what, cycles - asked);
    events_errors++;
  end
endtask

// -----------------------------------------------------------------------------
// Commits keyed to the synchronization state (+state_commits)
// -----------------------------------------------------------------------------
// SYNC_STATUS is polled, and the first time each of SEARCH, FREQ, PHASE and
// TRACK is seen a change of every kind is committed. The landing state of
// every commit is printed.
// PHASE follows only a FREQ record without the pattern margin. +wrong_shift=4
// configures a pilot shift of 4 (P = 3) against the shift of 3 on air, so only
// one symbol in four shows the margin, and every change keeps that shift until
// PHASE has been seen. The change committed in PHASE writes the right one.
bit [4:0] state_committed;

always @(posedge clk) begin
  if (rst_n && dut.cfg_bus.land)
    $display("tb: commit landed in state %0d at cycle %0d", int'(dut.ctl_bus.state), cycles);
end

task automatic state_commit_sequence();
  logic [PDATA_W-1:0] status;
  int                 state;
  if (!$test$plusargs("state_commits")) return;
  state_committed = '0;
  while (state_committed[3:0] != '1) begin
    repeat (500) @(posedge clk);
    if (!rst_n) continue;
    u_apb.read(REG_SYNC_STATUS, status);
    state = int'(status[2:0]);
    if (state > int'(ST_TRACK) || state_committed[state]) continue;
    state_committed[state] = 1'b1;
    if (state == int'(ST_PHASE)) pilot_shift_force = 0;
    write_change(5, '0);
    tracked_commit(5);
    $display("tb: change of every kind committed in state %0d at cycle %0d", state, cycles);
    wait_landed("the state-keyed commit");
  end
endtask

// -----------------------------------------------------------------------------
// Soft restart while a symbol is written into the output buffer
// -----------------------------------------------------------------------------
// +flush_restart=<n>: n times, once the stream runs in LOCKED, the restart is
// written a few hundred carriers into a pass of the equalizer, so the symbol
// being written must be dropped as flushed (stream.rst). +expect_flush_drops
// asks for a count in CNT_DROP_FLUSH at the end.
int unsigned flush_restarts;

task automatic flush_restart_sequence();
  int     count;
  int     beats;
  longint seen;
  if (!$value$plusargs("flush_restart=%d", count)) return;
  for (int i = 0; i < count; i++) begin
    wait (dut.ctl_bus.state == ST_LOCKED);
    seen = u_sink.packets;
    wait (u_sink.packets >= seen + 2);
    u_sink.set_ready_percent(100);
    @(posedge clk iff (dut.u_eq.rot.valid && dut.u_eq.rot.sos));
    beats = $urandom_range(600, 200);
    while (beats > 0) begin
      @(posedge clk);
      if (dut.u_eq.rot.valid) beats--;
    end
    $display("tb: soft restart inside a pass of the equalizer at cycle %0d", cycles);
    u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
    u_score.new_run(1'b0);
    flush_restarts++;
    u_sink.set_ready_percent(ready_percent);
    wait (dut.ctl_bus.state != ST_LOCKED);
  end
endtask

// -----------------------------------------------------------------------------
// Soft restart while a window is in jcs_fft or jcs_pilot
// -----------------------------------------------------------------------------
// +flight_restart=<n>: n times, the restart is written +flight_min to
// +flight_max cycles (50 to 9,000 by default) after a window boundary, before
// the pass of that window reaches jcs_eq. Restart i waits for the state given
// by digit i of +flight_states (default 1234, FREQ to LOCKED) or a later one.
// The window was counted in CNT_WINDOWS at its boundary, so CNT_DROP_FLUSH
// must count exactly one. A pass handed to jcs_eq (stat.ev_pass) between the
// boundary and the restart means the window was not in flight, which fails.
// +check_counters compares the counters at the end.
int unsigned flight_restarts;
int unsigned flight_errors;
bit          flight_pass_seen;

always @(posedge clk) begin
  if (dut.stat_bus.ev_pass) flight_pass_seen <= 1'b1;
end

task automatic flight_restart_sequence();
  int                 count;
  int                 low;
  int                 high;
  int                 delay;
  int                 state;
  string              states;
  logic [PDATA_W-1:0] flushed_before;
  logic [PDATA_W-1:0] flushed_after;
  if (!$value$plusargs("flight_restart=%d", count)) return;
  if (!$value$plusargs("flight_min=%d", low)) low = 50;
  if (!$value$plusargs("flight_max=%d", high)) high = 9000;
  if (!$value$plusargs("flight_states=%s", states)) states = "1234";
  for (int i = 0; i < count; i++) begin
    state = int'(states[i%states.len()]) - int'("0");
    wait (int'(dut.ctl_bus.state) >= state);
    @(posedge clk iff dut.sync_bus.boundary);
    flight_pass_seen = 1'b0;
    delay = $urandom_range(high, low);
    repeat (delay) @(posedge clk);
    u_apb.read(REG_CNT_DROP_FLUSH, flushed_before);
    $display("tb: soft restart %0d cycles after a boundary in state %0d at cycle %0d", delay,
             int'(dut.ctl_bus.state), cycles);
    u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
    u_score.new_run(1'b0);
    flight_restarts++;
    if (flight_pass_seen) begin
      $display("tb: ERROR the window of the boundary reached jcs_eq before the restart");
      flight_errors++;
    end
    repeat (8) @(posedge clk);
    u_apb.read(REG_CNT_DROP_FLUSH, flushed_after);
    if (flushed_after != flushed_before + 1) begin
      $display("tb: ERROR CNT_DROP_FLUSH %0d to %0d over a restart with one window in flight",
               flushed_before, flushed_after);
      flight_errors++;
    end
    wait (dut.ctl_bus.state == ST_SEARCH);
  end
endtask

// -----------------------------------------------------------------------------
// Stress run (+stress)
// -----------------------------------------------------------------------------
// Random TREADY spells of 1 cycle to more than a symbol beside the random
// TREADY of +ready_percent, commits of a random kind at random times two to
// six symbols apart, a soft restart at ADC sample +stress_restart_at (in
// mid-packet when a packet comes within a symbol period) and a signal cut of 1
// to 6 symbols from ADC sample +stress_cut_at. The events are placed on the
// ADC timeline, because a forced gain set can hold off LOCKED. Every commit
// must land and the windows must add up to symbols and drops. The ADC sample
// of each event is printed for check_top.py, which judges the relock after the
// restart and after the return and the packets after the return.
bit          stress_on;
int unsigned stress_commits;
int unsigned stress_stalls;
longint      stress_back;
longint      stress_event_cycle;
bit          stress_lock_due;

always @(posedge clk) begin
  if (stress_lock_due && dut.ctl_bus.state == ST_LOCKED) begin
    stress_lock_due <= 1'b0;
    $display("tb: stress: LOCKED %0d cycles after the last event", cycles - stress_event_cycle);
  end
end

task automatic stress_stalls_loop();
  int unsigned length;
  while (stress_on) begin
    repeat ($urandom_range(300_000, 20_000)) @(posedge clk);
    case ($urandom_range(3, 0))
      0: length = 1;
      1: length = $urandom_range(63, 2);
      2: length = $urandom_range(20_000, 64);
      default: length = $urandom_range(250_000, 110_000);
    endcase
    $display("tb: stress: TREADY low for %0d cycles from cycle %0d", length, cycles);
    u_sink.hold_low(length);
    stress_stalls++;
    wait (u_sink.hold_left == 0);
  end
endtask

// +stress_force_max=1 keeps the gain-set force at automatic or the
// acquisition set, so the tracking set is never forced before LOCKED.
task automatic stress_commits_loop();
  int          kind;
  logic [31:0] value;
  int          force_max;
  if (!$value$plusargs("stress_force_max=%d", force_max)) force_max = 3;
  while (stress_on) begin
    repeat ($urandom_range(660_000, 220_000)) @(posedge clk);
    if (!stress_on) break;
    kind = $urandom_range(4, 0);
    case (kind)
      0: value = 32'($urandom_range(force_max, 0));
      1: value = 32'($urandom_range(8192, 0)) - 32'd4096;
      3: value = (BRANCHES > 1) ? 32'($urandom_range(3, 1)) : 32'd1;
      4: value = 32'($urandom_range(1024, 64));
      default: value = '0;
    endcase
    write_change(kind, value);
    commit();
    stress_commits++;
    $display("tb: stress: commit of kind %0d (value 0x%0h) at cycle %0d, state %0d", kind,
             value, cycles, int'(dut.ctl_bus.state));
    wait_landed($sformatf("stress commit of kind %0d", kind));
  end
endtask

task automatic stress_events();
  longint      restart_at;
  longint      cut_at;
  int unsigned cut;
  longint      waited;
  if (!$value$plusargs("stress_restart_at=%d", restart_at)) restart_at = 16 * SYMBOL_SAMPLES;
  if (!$value$plusargs("stress_cut_at=%d", cut_at)) cut_at = 34 * SYMBOL_SAMPLES;

  // Soft restart, in mid-packet when one comes
  wait_adc(0, restart_at);
  for (waited = 0; waited < drain / 3 && !m_axis_tvalid; waited++) @(posedge clk);
  if (m_axis_tvalid) repeat ($urandom_range(300, 1)) @(posedge clk);
  $display("tb: stress: soft restart at ADC sample %0d, cycle %0d, state %0d, %s",
           dut.u_top_chk.adc_sample(), cycles, int'(dut.ctl_bus.state),
           m_axis_tvalid ? "in mid-packet" : "no packet on the stream");
  u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
  u_score.new_run(1'b0);
  stress_event_cycle = cycles;
  stress_lock_due    = 1'b1;

  // Signal cut
  wait_adc(0, cut_at);
  cut = $urandom_range(6 * SYMBOL_SAMPLES, SYMBOL_SAMPLES);
  $display("tb: stress: signal cut for %0d ADC samples from ADC sample %0d, state %0d", cut,
           adc_position(0), int'(dut.ctl_bus.state));
  silent <= longint'(cut);
  u_score.new_run(1'b0);
  @(posedge clk);
  wait (silent == 0);
  stress_back        = cycles;
  stress_event_cycle = cycles;
  stress_lock_due    = 1'b1;
  $display("tb: stress: signal back at ADC sample %0d after packet %0d, cycle %0d, state %0d",
           dut.u_top_chk.adc_sample(), u_sink.packets, cycles, int'(dut.ctl_bus.state));
endtask

task automatic stress_sequence();
  if (!$test$plusargs("stress")) return;
  stress_on = 1'b1;
  fork
    stress_stalls_loop();
    stress_commits_loop();
  join_none
  stress_events();
endtask

// The stress loops end with the stimulus, before the drain is judged.
always @(posedge clk) begin
  if (stress_on && g_adc[0].u_adc.done) stress_on <= 1'b0;
end

// -----------------------------------------------------------------------------
// Loss of every branch in use (+cut_offset)
// -----------------------------------------------------------------------------
// Once the block is LOCKED and has sent three packets, the strobes of every
// branch stop +cut_offset Fs samples after the instant of a window boundary
// and return +cut_length ADC samples later on the same cadence. Firmware then
// commits the branch enables cleared and, once that commit is decided, set
// again. The run ends +relock_packets packets after the new LOCKED.
// +cut_in_window tells where the cut must fall, +search_within gives the ADC
// samples from the cut to SEARCH and +relock_within the symbol periods from
// the landing of the second commit to LOCKED.
localparam logic [PADDR_W-1:0] REG_CNT_LOCK_LOSSES = 12'h314;
localparam int IRQ_UNLOCK = 1;
localparam int IRQ_BRANCH_LOST = 6;

// Decision limits of a commit while no window is collected
localparam longint DRAIN_CYCLES = 491_520;
localparam longint REFRESH_CYCLES = 1344;
localparam longint POLL_CYCLES = 64;

bit          cut_on;
bit          cut_enable_due;
longint      cut_sample;
longint      cut_enable;
longint      cut_left_at;
longint      cut_search_at;
longint      cut_confirm_at;
longint      cut_relock_at;
longint      cut_windows_at;
bit          cut_first_seen;
int unsigned cut_reacquires;
sync_state_e cut_state_was;
longint      last_boundary_cycle;
longint      landing_boundary_cycle;
longint      last_land_cycle;

always @(posedge clk) begin
  if (rst_n && dut.sync_bus.boundary) last_boundary_cycle <= cycles;
  if (rst_n && dut.cfg_bus.land) begin
    last_land_cycle        <= cycles;
    landing_boundary_cycle <= dut.sync_bus.boundary ? cycles : last_boundary_cycle;
  end
end

always @(posedge clk) begin
  cut_state_was <= dut.ctl_bus.state;
  if (cut_on && rst_n) begin
    if (dut.acq_bus.reacquire) cut_reacquires++;
    if (cut_left_at < 0 && dut.ctl_bus.state != ST_LOCKED) begin
      cut_left_at = adc_position(0);
      $display("tb: state %0d after LOCKED at ADC sample %0d", int'(dut.ctl_bus.state),
               cut_left_at);
    end
    if (cut_search_at < 0 && dut.ctl_bus.state == ST_SEARCH) begin
      cut_search_at = adc_position(0);
      $display("tb: SEARCH at ADC sample %0d", cut_search_at);
    end
    if (cut_enable_due && dut.cfg_bus.land) begin
      cut_enable_due = 1'b0;
      cut_enable     = adc_position(0);
    end
    if (cut_enable >= 0 && cut_confirm_at < 0 && dut.acq_bus.confirmed) begin
      cut_confirm_at = adc_position(0);
      cut_windows_at = window_count;
    end
    if (cut_enable >= 0 && cut_relock_at < 0 && dut.ctl_bus.state == ST_LOCKED
        && cut_state_was != ST_LOCKED)
      cut_relock_at = adc_position(0);

    // First packet after the new LOCKED, numbered from the confirmation
    if (cut_relock_at >= 0 && !cut_first_seen && m_axis_tvalid && m_axis_tready
        && m_axis_tuser[SYM_W+CAR_W-1:SYM_W] == '0) begin
      cut_first_seen = 1'b1;
      $display("tb: first packet after the new LOCKED is symbol %0d, flag %0b, %0d windows since the confirmation",
               m_axis_tuser[SYM_W-1:0], m_axis_tuser[TUSER_W-1], window_count - cut_windows_at);
      if (!m_axis_tuser[TUSER_W-1]) begin
        $display("tb: ERROR first packet after the new LOCKED without the flag");
        events_errors++;
      end
      if (longint'(m_axis_tuser[SYM_W-1:0]) >= window_count - cut_windows_at) begin
        $display("tb: ERROR symbol %0d not numbered from the new confirmation",
                 m_axis_tuser[SYM_W-1:0]);
        events_errors++;
      end
    end
  end
end

// A request with no window collected is decided once the retiring bank has
// drained, 491,520 cycles after the last boundary at or before the previous
// landing, and the refresh after that landing has ended. The refresh takes
// 1344 cycles plus one per pilot read, taken here as at most 1344 more.
task automatic commit_decided(input string what);
  logic   [PDATA_W-1:0] status;
  longint               asked;
  longint               limit;
  asked = cycles;
  limit = asked;
  if (landing_boundary_cycle + DRAIN_CYCLES > limit)
    limit = landing_boundary_cycle + DRAIN_CYCLES;
  if (last_land_cycle + 2 * REFRESH_CYCLES > limit) limit = last_land_cycle + 2 * REFRESH_CYCLES;
  limit += POLL_CYCLES;
  do begin
    repeat (8) @(posedge clk);
    u_apb.read(REG_CFG_STATUS, status);
  end while (status[16] && cycles < limit);
  if (status[16]) begin
    $display("tb: ERROR %s still pending %0d cycles after the request, limit %0d", what,
             cycles - asked, limit - asked);
    events_errors++;
  end else begin
    $display("tb: %s decided within %0d cycles of the request (limit %0d), generation %0d",
             what, cycles - asked, limit - asked, status[7:0]);
  end
endtask

task automatic all_branches_mute(input int strobes);
  for (int b = 0; b < BRANCHES; b++) adc_mute(b, strobes);
endtask

task automatic stop_files();
  for (int b = 0; b < BRANCHES; b++) begin
    if (b == 0) g_adc[0].u_adc.stop();
    else g_adc[BRANCHES-1].u_adc.stop();
  end
endtask

function automatic longint symbol_samples();
  return 8 * (longint'(fft_size(mode_e'(mode))) + longint'(guard_len(mode_e'(mode),
                                                                     guard_e'(guard))));
endfunction

task automatic cut_all_sequence();
  longint               offset;
  longint               length;
  longint               boundary_at;
  longint               back;
  longint               packets_at;
  int                   relock_packets;
  int                   in_window;
  logic   [PDATA_W-1:0] ctrl;
  logic   [PDATA_W-1:0] status;
  logic   [PDATA_W-1:0] generation;
  logic   [PDATA_W-1:0] raw;
  logic   [PDATA_W-1:0] losses;
  logic   [PDATA_W-1:0] losses_after;
  logic   [PDATA_W-1:0] windows;
  logic   [PDATA_W-1:0] windows_after;
  logic   [PDATA_W-1:0] windows_before;
  logic   [PDATA_W-1:0] flushed;
  logic   [PDATA_W-1:0] flushed_before;
  if (!$value$plusargs("cut_offset=%d", offset)) return;
  if (!$value$plusargs("cut_length=%d", length)) $fatal(1, "tb: +cut_length missing");
  if (!$value$plusargs("cut_in_window=%d", in_window)) in_window = -1;
  if (!$value$plusargs("relock_packets=%d", relock_packets)) relock_packets = 5;

  // Cut at a boundary plus the offset
  wait (dut.ctl_bus.state == ST_LOCKED && u_sink.packets >= 3);
  u_apb.read(REG_CNT_LOCK_LOSSES, losses);
  u_apb.write(REG_IRQ_RAW, 32'h0000_00FF);
  @(posedge clk iff dut.sync_bus.boundary);
  boundary_at = adc_position(0) - longint'(dut.u_top_chk.ddc_delay);
  repeat (16) @(posedge clk);
  u_apb.read(REG_CNT_WINDOWS, windows_before);
  u_apb.read(REG_CNT_DROP_FLUSH, flushed_before);
  wait_adc(0, boundary_at + 8 * offset);
  all_branches_mute(-1);
  cut_sample     = adc_position(0);
  cut_left_at    = -1;
  cut_search_at  = -1;
  cut_confirm_at = -1;
  cut_relock_at  = -1;
  cut_enable     = -1;
  cut_on         = 1'b1;
  $display("tb: every branch stops at ADC sample %0d, %0d Fs samples after the boundary of window %0d, collecting %0b, after packet %0d, cycle %0d",
           cut_sample, offset, dut.sync_bus.symbol, dut.sync_bus.collecting, u_sink.packets,
           cycles);
  if (in_window >= 0 && dut.sync_bus.collecting != in_window[0]) begin
    $display("tb: ERROR the cut was to fall %0s a window", in_window != 0 ? "inside" : "outside");
    events_errors++;
  end

  // A window cut by the loss counts once as a window and once as a flushed
  // drop, and CNT_WINDOWS then stops.
  wait_adc(0, cut_sample + 64);
  u_apb.read(REG_CNT_WINDOWS, windows);
  u_apb.read(REG_CNT_DROP_FLUSH, flushed);
  $display("tb: CNT_WINDOWS %0d to %0d and CNT_DROP_FLUSH %0d to %0d over the cut", windows_before,
           windows, flushed_before, flushed);
  if (in_window >= 0
      && (windows != windows_before + in_window || flushed != flushed_before + in_window)) begin
    $display("tb: ERROR %0d window cut expected in CNT_WINDOWS and CNT_DROP_FLUSH", in_window);
    events_errors++;
  end

  // Strobes back on the old cadence
  wait_adc(0, cut_sample + length);
  all_branches_mute(0);
  back = adc_position(0);
  dut.u_top_chk.skip_samples(back - cut_sample);
  $display("tb: strobes back at ADC sample %0d after %0d ADC samples (%.2f symbol periods), state %0d, cycle %0d",
           back, back - cut_sample, real'(back - cut_sample) / real'(symbol_samples()),
           int'(dut.ctl_bus.state), cycles);

  // Events of a lost lock
  u_apb.read(REG_IRQ_RAW, raw);
  u_apb.read(REG_CNT_LOCK_LOSSES, losses_after);
  u_apb.read(REG_SYNC_STATUS, status);
  $display("tb: before the commits SYNC_STATUS 0x%08h, IRQ_RAW 0x%02h, CNT_LOCK_LOSSES %0d to %0d",
           status, raw[7:0], losses, losses_after);
  if (!raw[IRQ_BRANCH_LOST] || !raw[IRQ_UNLOCK]) begin
    $display("tb: ERROR IRQ_RAW 0x%02h after the loss, BRANCH_LOST and UNLOCK expected",
             raw[7:0]);
    events_errors++;
  end
  if (losses_after != losses + 1) begin
    $display("tb: ERROR CNT_LOCK_LOSSES moved by %0d over the loss, 1 expected",
             losses_after - losses);
    events_errors++;
  end
  if (status[17:0] != '0) begin
    $display("tb: ERROR SYNC_STATUS 0x%08h, bits 17:0 zero expected", status);
    events_errors++;
  end
  u_apb.read(REG_CNT_WINDOWS, windows_after);
  if (windows_after != windows) begin
    $display("tb: ERROR CNT_WINDOWS moved from %0d to %0d while every branch was lost", windows,
             windows_after);
    events_errors++;
  end

  // Enables cleared, then set again
  u_apb.read(REG_CFG_STATUS, generation);
  u_apb.read(REG_CTRL, ctrl);
  u_apb.write(REG_CTRL, ctrl & ~(32'((1 << BRANCHES) - 1) << CTRL_BRANCH));
  commit();
  commit_decided("the commit of branch_en 0");
  u_apb.read(REG_CFG_STATUS, status);
  if (status[7:0] != generation[7:0] + 8'd1) begin
    $display("tb: ERROR generation %0d after the commit of branch_en 0, %0d expected",
             status[7:0], generation[7:0] + 8'd1);
    events_errors++;
  end
  u_apb.write(REG_CTRL, ctrl);
  cut_enable_due = 1'b1;
  commit();
  commit_decided("the commit of branch_en 1");
  if (cut_enable >= 0) $display("tb: branches enabled again at ADC sample %0d", cut_enable);
  u_apb.read(REG_CFG_STATUS, status);
  if (status[7:0] != generation[7:0] + 8'd2) begin
    $display("tb: ERROR generation %0d after the commit of branch_en 1, %0d expected",
             status[7:0], generation[7:0] + 8'd2);
    events_errors++;
  end

  // Reacquisition
  wait (cut_relock_at >= 0 || g_adc[0].u_adc.done);
  if (cut_relock_at < 0) return;
  packets_at = u_sink.packets;
  u_apb.read(REG_SYNC_STATUS, status);
  $display("tb: LOCKED again at ADC sample %0d, %.2f symbol periods after the enable landed, mode %0d guard %0d, after packet %0d",
           cut_relock_at, real'(cut_relock_at - cut_enable) / real'(symbol_samples()),
           status[5:4], status[7:6], packets_at);
  if (status[5:4] != 2'(mode) || status[7:6] != 2'(guard)) begin
    $display("tb: ERROR locked again on mode %0d guard %0d", status[5:4], status[7:6]);
    events_errors++;
  end
  wait (u_sink.packets >= packets_at + relock_packets || g_adc[0].u_adc.done);
  if (!g_adc[0].u_adc.done) begin
    $display("tb: ADC files stopped %0d packets after the new LOCKED, cycle %0d", relock_packets,
             cycles);
    stop_files();
  end
endtask

task automatic cut_all_report();
  longint search_bound;
  real    relock_bound;
  real    confirm_bound;
  real    period;
  if (!cut_on) return;
  if (!$value$plusargs("search_within=%d", search_bound)) $fatal(1, "tb: +search_within missing");
  if (!$value$plusargs("relock_within=%f", relock_bound)) $fatal(1, "tb: +relock_within missing");
  if (!$value$plusargs("confirm_within=%f", confirm_bound))
    $fatal(1, "tb: +confirm_within missing");
  period = real'(symbol_samples());
  $display("tb: loss of every branch: LOCKED left %0d, SEARCH %0d ADC samples after the cut, %0d acq.reacquire pulses",
           cut_left_at < 0 ? -1 : cut_left_at - cut_sample,
           cut_search_at < 0 ? -1 : cut_search_at - cut_sample, cut_reacquires);
  if (cut_search_at < 0 || cut_search_at - cut_sample > search_bound) begin
    $display("tb: ERROR no return to SEARCH within %0d ADC samples of the cut", search_bound);
    events_errors++;
  end
  if (cut_reacquires == 0) begin
    $display("tb: ERROR no acq.reacquire pulse after the cut");
    events_errors++;
  end
  if (cut_enable < 0) begin
    $display("tb: ERROR the commit of branch_en 1 never landed");
    events_errors++;
    return;
  end
  if (cut_confirm_at < 0) begin
    $display("tb: ERROR no pair confirmed after the enable");
    events_errors++;
  end else begin
    $display("tb: pair confirmed %.2f symbol periods after the enable landed, limit %.1f",
             real'(cut_confirm_at - cut_enable) / period, confirm_bound);
    if (real'(cut_confirm_at - cut_enable) / period > confirm_bound) begin
      $display("tb: ERROR pair confirmed late");
      events_errors++;
    end
  end
  if (cut_relock_at < 0) begin
    $display("tb: ERROR not LOCKED again after the enable");
    events_errors++;
  end else begin
    $display("tb: LOCKED %.2f symbol periods after the enable landed, limit %.1f",
             real'(cut_relock_at - cut_enable) / period, relock_bound);
    if (real'(cut_relock_at - cut_enable) / period > relock_bound) begin
      $display("tb: ERROR LOCKED again late");
      events_errors++;
    end
    if (!cut_first_seen) begin
      $display("tb: ERROR no packet after the new LOCKED");
      events_errors++;
    end
  end
endtask

// -----------------------------------------------------------------------------
// Start and report
// -----------------------------------------------------------------------------
initial begin
  events_errors      = 0;
  irq_running        = 1'b0;
  flush_restarts     = 0;
  flight_restarts    = 0;
  flight_errors      = 0;
  flight_pass_seen   = 1'b0;
  stress_on          = 1'b0;
  stress_commits     = 0;
  stress_stalls      = 0;
  stress_back        = 0;
  stress_event_cycle = 0;
  stress_lock_due    = 1'b0;
  state_committed    = '0;
  cut_on                 = 1'b0;
  cut_enable_due         = 1'b0;
  cut_first_seen         = 1'b0;
  cut_reacquires         = 0;
  last_boundary_cycle    = -DRAIN_CYCLES;
  landing_boundary_cycle = -DRAIN_CYCLES;
  last_land_cycle        = -REFRESH_CYCLES;
  for (int i = 0; i < IRQ_BITS; i++) begin
    irq_raised[i]  = 0;
    irq_cleared[i] = 0;
  end
end

task automatic events_sequences();
  fork
    irq_handler();
    state_commit_sequence();
    flush_restart_sequence();
    flight_restart_sequence();
    cut_all_sequence();
  join_none
  if ($test$plusargs("stress")) begin
    fork
      stress_sequence();
    join_none
  end
endtask

task automatic events_report();
  logic [PDATA_W-1:0] flushed;
  irq_report();
  cut_all_report();
  if ($test$plusargs("state_commits"))
    $display("tb: state-keyed commits in states 0 to 3: %b", state_committed[3:0]);
  if ($test$plusargs("expect_flush_drops")) begin
    u_apb.read(REG_CNT_DROP_FLUSH, flushed);
    $display("tb: %0d soft restarts inside a pass, CNT_DROP_FLUSH %0d", flush_restarts, flushed);
    if (flushed == 0) begin
      $display("tb: ERROR no symbol dropped by a flush");
      events_errors++;
    end
  end
  if ($test$plusargs("flight_restart")) begin
    $display("tb: %0d soft restarts timed for a window in flight, %0d errors", flight_restarts,
             flight_errors);
    events_errors += flight_errors;
    if (flight_restarts == 0) begin
      $display("tb: ERROR no soft restart with a window in flight");
      events_errors++;
    end
  end
  if ($test$plusargs("stress")) begin
    $display("tb: stress: %0d commits, %0d TREADY spells", stress_commits, stress_stalls);
    if (stress_back == 0) begin
      $display("tb: ERROR stress: the signal cut never happened");
      events_errors++;
    end
  end
endtask
