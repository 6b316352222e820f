// =============================================================================
// jcs_tb_extra.svh : branch events, reconfiguration and reset sequences
// =============================================================================
// Included inside tb_top, so the tasks below use its bus-functional models.

int unsigned extra_errors;

localparam logic [PADDR_W-1:0] REG_CFG_STATUS = 12'h214;

// -----------------------------------------------------------------------------
// Window in progress
// -----------------------------------------------------------------------------
int unsigned window_symbol;
longint      window_count;

always @(posedge clk) begin
  if (!rst_n) begin
    window_count <= 0;
  end else if (dut.win_bus.valid && dut.win_bus.first && dut.win_bus.branch == 0) begin
    window_symbol <= 32'(dut.win_bus.desc.symbol);
    window_count  <= window_count + 1;
  end
end

function automatic longint adc_position(input int branch);
  if (branch == 0) return longint'(g_adc[0].u_adc.next);
  return longint'(g_adc[BRANCHES-1].u_adc.next);
endfunction

task automatic adc_mute(input int branch, input int strobes);
  if (branch == 0) g_adc[0].u_adc.mute(strobes);
  else g_adc[BRANCHES-1].u_adc.mute(strobes);
endtask

task automatic wait_adc(input int branch, input longint sample);
  while (adc_position(branch) < sample) @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Flag checks on chosen output symbols
// -----------------------------------------------------------------------------
// A symbol registered here must leave flagged, or be missing from the stream
// with a gap that the scoreboard already requires to be flagged.
int unsigned flag_due[$];
string       flag_reason[$];
int unsigned flag_seen;
int unsigned drops_locked;

task automatic expect_flag(input int unsigned symbol, input string reason);
  flag_due.push_back(symbol);
  flag_reason.push_back(reason);
  $display("tb: symbol %0d must be flagged (%s)", symbol, reason);
endtask

always @(posedge clk) begin
  if (rst_n && m_axis_tvalid && m_axis_tready && m_axis_tuser[SYM_W+CAR_W-1:SYM_W] == '0) begin
    for (int i = 0; i < flag_due.size(); i++) begin
      if (m_axis_tuser[SYM_W-1:0] == SYM_W'(flag_due[i])) begin
        flag_seen++;
        if (!m_axis_tuser[TUSER_W-1]) begin
          $display("tb: ERROR symbol %0d is not flagged (%s)", flag_due[i], flag_reason[i]);
          extra_errors++;
        end
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Branch loss and return at scheduled ADC samples
// -----------------------------------------------------------------------------
// The strobes of a branch stop at +drop_b<b> and come back at +rejoin_b<b>.
// A lost branch stays out until it has been disabled, so firmware commits the
// enables without it and then with it again.
task automatic wait_landing();
  logic [PDATA_W-1:0] status;
  do begin
    repeat (200) @(posedge clk);
    u_apb.read(REG_CFG_STATUS, status);
  end while (status[16]);
endtask

task automatic branch_events(input int branch);
  longint              drop_at;
  longint              rejoin_at;
  logic  [PDATA_W-1:0] status;
  logic  [PDATA_W-1:0] ctrl;
  string               name;
  name = $sformatf("drop_b%0d=%%d", branch);
  if (!$value$plusargs(name, drop_at)) return;
  name = $sformatf("rejoin_b%0d=%%d", branch);
  if (!$value$plusargs(name, rejoin_at)) rejoin_at = -1;

  wait_adc(branch, drop_at);
  adc_mute(branch, -1);
  $display("tb: branch %0d strobes stop at ADC sample %0d, window %0d in progress, cycle %0d",
           branch, drop_at, window_symbol, cycles);
  if (dut.sync_bus.collecting) expect_flag(window_symbol, "branch lost in this window");
  else expect_flag(window_symbol + 1, "first window without the lost branch");
  if (dut.ctl_bus.state == ST_LOCKED) drops_locked++;
  repeat (48 * 64) @(posedge clk);
  u_apb.read(REG_SYNC_STATUS, status);
  if (status[16+branch]) begin
    $display("tb: ERROR branch %0d still active 64 samples after its strobes stopped", branch);
    extra_errors++;
  end
  if (rejoin_at < 0) return;

  wait_adc(branch, rejoin_at);
  adc_mute(branch, 0);
  u_apb.read(REG_CTRL, ctrl);
  u_apb.write(REG_CTRL, ctrl & ~(32'(1) << (CTRL_BRANCH + branch)));
  commit();
  wait_landing();
  u_apb.write(REG_CTRL, ctrl);
  commit();
  $display("tb: branch %0d strobes return at ADC sample %0d, enabled again at cycle %0d", branch,
           rejoin_at, cycles);
  for (longint waited = 0; waited < drain; waited += 1000) begin
    repeat (1000) @(posedge clk);
    u_apb.read(REG_SYNC_STATUS, status);
    if (status[16+branch]) break;
  end
  if (!status[16+branch]) begin
    $display("tb: ERROR branch %0d not active after its return and enable", branch);
    extra_errors++;
  end
endtask

// -----------------------------------------------------------------------------
// Reconfiguration in operation
// -----------------------------------------------------------------------------
// Each line of +changes is "ADC sample, kind, value" (kinds 0 gain force, 1 IF
// word step, 2 pilot and table reload, 3 branch enables, 4 CSI scale). It is
// written when branch 0 reaches the sample, then committed.
localparam logic [PADDR_W-1:0] REG_CSI_SCALE = 12'h150;

longint      cfg_change_sample[$];
int          cfg_change_kind  [$];
logic [31:0] cfg_change_value [$];
int unsigned commits_landed;
bit          commit_pending;
logic [7:0]  commit_generation;
int          commit_kind;
int unsigned boundary_age;
bit          first_window_due;
logic [7:0]  landed_generation;
int unsigned gain_checks;
longint      nco_before;
bit          nco_watch;


task automatic load_changes(input string path);
  int          fd;
  longint      sample;
  int          kind;
  logic [31:0] value;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "tb: cannot open %s", path);
  while ($fscanf(fd, "%d %d %h\n", sample, kind, value) == 3) begin
    cfg_change_sample.push_back(sample);
    cfg_change_kind.push_back(kind);
    cfg_change_value.push_back(value);
  end
  $fclose(fd);
  $display("tb: %0d configuration changes from %s", cfg_change_sample.size(), path);
endtask

task automatic tracked_commit(input int kind);
  logic [PDATA_W-1:0] status;
  u_apb.read(REG_CFG_STATUS, status);
  commit_generation = status[7:0];
  commit_kind       = kind;
  commit();
  commit_pending = 1'b1;
endtask

task automatic reconfig_sequence();
  string              path;
  logic [PDATA_W-1:0] ctrl;
  logic [PDATA_W-1:0] if_word;
  if (!$value$plusargs("changes=%s", path)) return;
  load_changes(path);
  for (int i = 0; i < cfg_change_sample.size(); i++) begin
    wait_adc(0, cfg_change_sample[i]);
    case (cfg_change_kind[i])
      0: begin
        u_apb.read(REG_CTRL, ctrl);
        ctrl[9:8] = cfg_change_value[i][1:0];
        u_apb.write(REG_CTRL, ctrl);
      end
      1: begin
        u_apb.read(REG_IF_WORD, if_word);
        u_apb.write(REG_IF_WORD, if_word + cfg_change_value[i]);
      end
      2: write_pilots();
      3: begin
        u_apb.read(REG_CTRL, ctrl);
        ctrl[CTRL_BRANCH+:2] = cfg_change_value[i][1:0];
        u_apb.write(REG_CTRL, ctrl);
      end
      default: u_apb.write(REG_CSI_SCALE, cfg_change_value[i]);
    endcase
    tracked_commit(cfg_change_kind[i]);
    $display("tb: change %0d (kind %0d, value 0x%0h) committed at ADC sample %0d, cycle %0d", i,
             cfg_change_kind[i], cfg_change_value[i], adc_position(0), cycles);
  end
endtask

// The landing must follow the first boundary after the request, and the next
// window must carry the new generation and leave flagged.
always @(posedge clk) begin
  if (!rst_n) begin
    commit_pending   <= 1'b0;
    boundary_age     <= 0;
    first_window_due <= 1'b0;
    nco_watch        <= 1'b0;
  end else begin
    if (commit_pending && dut.sync_bus.boundary) boundary_age <= 1;
    else if (boundary_age > 0) boundary_age <= boundary_age + 1;
    if (commit_pending && boundary_age == 3) begin
      boundary_age   <= 0;
      commit_pending <= 1'b0;
      if (dut.cfg_bus.cfg.generation == commit_generation) begin
        $display("tb: ERROR commit of kind %0d did not land at the boundary after window %0d",
                 commit_kind, dut.sync_bus.symbol);
        extra_errors++;
      end
    end
    if (dut.cfg_bus.land) begin
      commits_landed++;
      first_window_due  <= 1'b1;
      landed_generation <= dut.cfg_bus.cfg.generation;
      if (commit_kind == 0 && dut.ctl_bus.state inside {ST_TRACK, ST_LOCKED}) begin
        nco_watch  <= 1'b1;
        nco_before <= longint'(dut.ctl_bus.nco_corr);
      end
      commit_kind <= -1;
    end
    if (first_window_due && dut.win_bus.valid && dut.win_bus.first && dut.win_bus.branch == 0)
    begin
      first_window_due <= 1'b0;
      if (dut.win_bus.desc.generation != landed_generation) begin
        $display("tb: ERROR window %0d carries generation %0d after generation %0d landed",
                 dut.win_bus.desc.symbol, dut.win_bus.desc.generation, landed_generation);
        extra_errors++;
      end
      if (dut.ctl_bus.state == ST_LOCKED) expect_flag(32'(dut.win_bus.desc.symbol),
                                                      "first symbol of a new generation");
    end

    // A gain switch keeps the carrier integrator, so the next update is a
    // normal loop step and not a jump (1/16 carrier spacing at most). Before
    // TRACK the next update is an acquisition or integer offset, which may jump.
    if (nco_watch && longint'(dut.ctl_bus.nco_corr) != nco_before) begin
      longint step;
      nco_watch <= 1'b0;
      gain_checks++;
      step = longint'(dut.ctl_bus.nco_corr) - nco_before;
      if (step < 0) step = -step;
      $display("tb: carrier correction steps by %0d LSB at the first update after a gain switch",
               step);
      if (step > (longint'(1) << (18 - int'(dut.sync_bus.mode))) / 16) begin
        $display("tb: ERROR carrier correction jumps at a gain switch");
        extra_errors++;
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Reset and soft restart with every port busy in the first cycle after
// -----------------------------------------------------------------------------
// Each one starts in the middle of a packet. The end is placed so that an ADC
// strobe, an APB setup phase and TREADY high all fall in the first cycle after
// it: for the reset the cycle in which rst_n is first seen high, for the soft
// restart the cycle after the cfg.restart pulse.
localparam logic [PADDR_W-1:0] REG_COMMIT_ERROR = 12'h218;
localparam logic [PADDR_W-1:0] REG_CNT_WINDOWS = 12'h300;
localparam logic [PADDR_W-1:0] REG_CNT_REFUSED = 12'h31C;
localparam logic [PADDR_W-1:0] REG_IRQ_RAW = 12'h380;
localparam logic [PADDR_W-1:0] REG_IRQ_ENABLE = 12'h384;
localparam int IRQ_COMMIT_REFUSED = 4;

longint boundaries;

always @(posedge clk) begin
  if (!rst_n) boundaries <= 0;
  else if (dut.sync_bus.boundary) boundaries <= boundaries + 1;
end

logic   first_after;
longint first_after_cycle;
bit     first_after_checked;

always @(posedge clk) begin
  if (first_after_cycle != 0 && cycles == first_after_cycle) begin
    first_after_checked = 1'b1;
    if (!(adc_valid[0] && psel && !penable && m_axis_tready)) begin
      $display("tb: ERROR first cycle after %s: adc_valid %0b, APB setup %0b, TREADY %0b",
               first_after ? "the reset" : "the soft restart", adc_valid[0], psel && !penable,
               m_axis_tready);
      extra_errors++;
    end
    first_after_cycle = 0;
  end
end

task automatic wait_packet_middle();
  longint seen;
  seen = u_sink.packets;
  wait (u_sink.packets >= seen + 2);
  wait (m_axis_tvalid);
  repeat ($urandom_range(300, 1)) @(posedge clk);
endtask

task automatic port_reset_sequence();
  logic [PDATA_W-1:0] status;
  if (!$test$plusargs("port_reset")) return;

  // Reset alone
  wait_packet_middle();
  $display("tb: reset in mid-packet at cycle %0d", cycles);
  #0.1 rst_n = 1'b0;
  u_score.new_run(1'b1);
  repeat ($urandom_range(12, 1)) @(posedge clk);
  u_sink.set_ready_percent(100);
  @(posedge clk iff tick);
  first_after         = 1'b1;
  first_after_cycle   = cycles + 1;
  first_after_checked = 1'b0;
  #0.1 rst_n = 1'b1;
  u_apb.read(REG_SYNC_STATUS, status);
  if (status[2:0] != 3'(ST_SEARCH) || status[8]) begin
    $display("tb: ERROR status 0x%08h in the first access after reset", status);
    extra_errors++;
  end
  u_sink.set_ready_percent(ready_percent);
  if (!first_after_checked) begin
    $display("tb: ERROR first cycle after the reset not checked");
    extra_errors++;
  end
  check_loop_reset();
  configure();

  // Soft restart alone, its write ending where the next cycle has a strobe
  wait_packet_middle();
  u_sink.set_ready_percent(100);
  @(posedge clk iff cadence == 4);
  $display("tb: soft restart in mid-packet at cycle %0d", cycles);
  first_after         = 1'b0;
  first_after_cycle   = cycles + 3;
  first_after_checked = 1'b0;
  u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
  u_score.new_run(1'b0);
  u_apb.read(REG_SYNC_STATUS, status);
  if (status[2:0] != 3'(ST_SEARCH)) begin
    $display("tb: ERROR status 0x%08h in the first access after the soft restart", status);
    extra_errors++;
  end
  u_sink.set_ready_percent(ready_percent);
  if (!first_after_checked) begin
    $display("tb: ERROR first cycle after the soft restart not checked");
    extra_errors++;
  end
endtask

// -----------------------------------------------------------------------------
// Distant IF word after reset (DR-2)
// -----------------------------------------------------------------------------
// The block first runs at an IF word that puts the signal outside the band,
// so no window is collected. The right word, committed later, must land at
// once, and the block must then lock.
task automatic distant_if_sequence();
  logic   [PDATA_W-1:0] wrong;
  logic   [PDATA_W-1:0] status;
  logic   [PDATA_W-1:0] windows;
  longint               asked;
  if (!$value$plusargs("distant_if=%h", wrong)) return;
  u_apb.write(REG_IF_WORD, wrong);
  commit();
  repeat (int'(drain)) @(posedge clk);
  u_apb.read(REG_SYNC_STATUS, status);
  u_apb.read(REG_CNT_WINDOWS, windows);
  $display("tb: at IF word 0x%08h after %0d cycles: state %0d, %0d windows", wrong, cycles,
           status[2:0], windows);
  if (status[2:0] != 3'(ST_SEARCH) || windows != 0) begin
    $display("tb: ERROR the signal was found at the distant IF word");
    extra_errors++;
  end
  u_apb.read(REG_CFG_STATUS, status);
  commit_generation = status[7:0];
  u_apb.write(REG_IF_WORD, 32'h3000_0000);
  commit();
  asked = cycles;
  do begin
    @(posedge clk);
  end while (dut.cfg_bus.cfg.generation == commit_generation && cycles < asked + 10000);
  $display("tb: IF word 0x30000000 landed %0d cycles after the request", cycles - asked);
  if (cycles - asked > 8) begin
    $display("tb: ERROR the commit did not land at once");
    extra_errors++;
  end
endtask

// -----------------------------------------------------------------------------
// Refused configurations in operation
// -----------------------------------------------------------------------------
// Each bad value is committed once, checked against COMMIT_ERROR, CNT_REFUSED,
// IRQ_RAW, irq and the generation, then the good value is written back.
task automatic refuse_one(input logic [PADDR_W-1:0] addr, input logic [PDATA_W-1:0] bad,
                          input int reason);
  logic   [PDATA_W-1:0] good;
  logic   [PDATA_W-1:0] generation_was;
  logic   [PDATA_W-1:0] refused;
  logic   [PDATA_W-1:0] status;
  logic   [PDATA_W-1:0] value;
  longint               boundaries_was;
  u_apb.read(addr, good);
  u_apb.read(REG_CFG_STATUS, generation_was);
  u_apb.read(REG_CNT_REFUSED, refused);
  u_apb.write(addr, bad);

  // Request in the middle of a window, decided only at its boundary
  @(posedge clk iff (dut.win_bus.valid && dut.win_bus.first));
  repeat (1000) @(posedge clk);
  boundaries_was = boundaries;
  commit();
  wait (irq);
  if (boundaries == boundaries_was) begin
    $display("tb: ERROR refusal %0d decided inside a window", reason);
    extra_errors++;
  end
  wait_landing();
  u_apb.read(REG_CFG_STATUS, status);
  u_apb.read_expect(REG_COMMIT_ERROR, 32'(1) << reason);
  u_apb.read_expect(REG_CNT_REFUSED, refused + 1);
  u_apb.read(REG_IRQ_RAW, value);
  if (status[7:0] != generation_was[7:0] || !value[IRQ_COMMIT_REFUSED] || !irq) begin
    $display("tb: ERROR refusal %0d: generation %0d to %0d, IRQ_RAW 0x%02h, irq %0b", reason,
             generation_was[7:0], status[7:0], value, irq);
    extra_errors++;
  end
  $display("tb: 0x%08h at 0x%03h refused with reason %0d at cycle %0d", bad, addr, reason,
           cycles);
  u_apb.write(addr, good);
  u_apb.write(REG_IRQ_RAW, 32'(1) << IRQ_COMMIT_REFUSED);
  repeat (3) @(posedge clk);
  if (irq) begin
    $display("tb: ERROR irq still high after the refusal was cleared");
    extra_errors++;
  end
endtask

task automatic refuse_sequence();
  logic [PDATA_W-1:0] pilot;
  if (!$test$plusargs("refuse")) return;
  wait (u_sink.packets >= 2);
  u_apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_REFUSED);
  u_apb.read(REG_PILOT, pilot);
  refuse_one(REG_PILOT, {pilot[31:12], 4'd5, pilot[7:0]}, 0);
  refuse_one(REG_PILOT, {pilot[31:12], 4'd2, 3'd0, 5'd6}, 1);
  refuse_one(REG_CP_LEN, 32'd65, 2);
  refuse_one(REG_CP_LEN + 4, 32'd129, 3);
  refuse_one(REG_CP_LEN + 8, 32'd257, 4);
  refuse_one(REG_DELAY, 32'h00AA_A2AA, 5);
  u_apb.write(REG_IRQ_ENABLE, 32'd0);
endtask

// -----------------------------------------------------------------------------
// Window shift and commit at the same boundary
// -----------------------------------------------------------------------------
// With +commit_on_shift, a commit is requested as soon as the loop holds an
// integer window shift for the next boundary, so both land there together.
int unsigned shift_commits;
int unsigned shift_landings;
bit          shift_commit_due;
logic signed [SHIFT_W-1:0] boundary_shift;

always @(posedge clk) begin
  if (rst_n && dut.sync_bus.boundary) boundary_shift <= dut.sync_bus.shift_applied;
  if (rst_n && shift_commit_due && dut.cfg_bus.land) begin
    shift_commit_due <= 1'b0;
    if (boundary_shift != 0) shift_landings++;
    $display("tb: commit landed with a window shift of %0d samples applied", boundary_shift);
  end
end

task automatic shift_commit_sequence();
  if (!$test$plusargs("commit_on_shift")) return;
  wait (u_sink.packets >= 2);
  forever begin
    @(posedge clk iff (dut.ctl_bus.cmd_valid && dut.ctl_bus.shift != 0
                       && dut.ctl_bus.state == ST_LOCKED && !shift_commit_due));
    shift_commit_due = 1'b1;
    shift_commits++;
    tracked_commit(2);
    $display("tb: commit requested with a window shift of %0d pending at cycle %0d",
             dut.ctl_bus.shift, cycles);
    wait (!shift_commit_due);
  end
endtask

// -----------------------------------------------------------------------------
// Farrow skip or repeat while a commit is pending
// -----------------------------------------------------------------------------
// With +commit_on_cross=1 (skip) or -1 (repeat), a commit is requested as soon
// as the loop holds a phase step of that sign which, from the present Farrow
// fraction of branch 0, carries the position across a whole 2 Fs sample. Step
// and commit then act at the same boundary. A skip or repeat of the aimed kind
// must follow among the first eight fs strobes after that boundary, and the
// commit must land there (tracked_commit). Every skip and repeat is printed.
int          cross_sign;
int unsigned cross_commits;
int unsigned cross_hits;
int unsigned cross_skips;
int unsigned cross_repeats;
bit          cross_due;
bit          cross_watch;
int unsigned cross_strobes;
longint      fs_last;

always @(posedge clk) begin
  if (!rst_n || dut.cfg_bus.restart) begin
    fs_last     <= 0;
    cross_watch <= 1'b0;
  end else begin
    if (cross_due && dut.sync_bus.boundary) begin
      cross_due     <= 1'b0;
      cross_watch   <= 1'b1;
      cross_strobes <= 0;
      $display("tb: boundary after window %0d with shift %0d and step %0d applied, cycle %0d",
               dut.sync_bus.symbol, dut.sync_bus.shift_applied, dut.sync_bus.step_applied, cycles);
    end
    if (farrow_out_valid[0]) begin
      fs_last <= cycles;
      if (fs_last != 0 && cycles - fs_last > 60) cross_skips++;
      if (fs_last != 0 && cycles - fs_last < 36) cross_repeats++;
      if (fs_last != 0 && cycles - fs_last > 60)
        $display("tb: Farrow skip at cycle %0d, window %0d", cycles, window_symbol);
      if (fs_last != 0 && cycles - fs_last < 36)
        $display("tb: Farrow repeat at cycle %0d, window %0d", cycles, window_symbol);
      if (cross_watch) begin
        cross_strobes <= cross_strobes + 1;
        if (cross_strobes >= 8) begin
          cross_watch <= 1'b0;
        end else if (cross_sign > 0 ? cycles - fs_last > 60 : cycles - fs_last < 36) begin
          cross_watch <= 1'b0;
          cross_hits++;
          $display("tb: aimed %0s in the window where the commit landed", cross_name());
        end
      end
    end
  end
end

function automatic string cross_name();
  if (cross_sign > 0) return "skip";
  return "repeat";
endfunction

function automatic bit step_crosses(input int step);
  longint position;
  position = longint'(farrow_mu[0]) + 32 * longint'(step);
  return cross_sign > 0 ? position >= 65536 : position < 0;
endfunction

task automatic cross_commit_sequence();
  if (!$value$plusargs("commit_on_cross=%d", cross_sign)) return;
  wait (u_sink.packets >= 2);
  forever begin
    @(posedge clk iff (dut.ctl_bus.cmd_valid && dut.ctl_bus.state == ST_LOCKED && !cross_due
                       && !commit_pending && dut.ctl_bus.step != 0
                       && step_crosses(int'(dut.ctl_bus.step))));
    cross_due = 1'b1;
    cross_commits++;
    $display("tb: commit requested with step %0d pending at Farrow fraction %0d, cycle %0d",
             dut.ctl_bus.step, farrow_mu[0], cycles);
    tracked_commit(2);
    wait (!cross_due && !commit_pending);
  end
endtask

// -----------------------------------------------------------------------------
// Per-symbol trace of the pilot measurements (+trace_err)
// -----------------------------------------------------------------------------
bit trace_err;

initial trace_err = $test$plusargs("trace_err");

always @(posedge clk) begin
  if (trace_err && rst_n && dut.err_bus.valid)
    $display(
        "err: symbol %0d state %0d terr %0d ok %0b cerr %0d ok %0b energy %0d coherent %b prof %0b %0d %0d r %0d",
        dut.err_bus.symbol, dut.ctl_bus.state, dut.err_bus.terr, dut.err_bus.terr_ok,
        dut.err_bus.cerr, dut.err_bus.cerr_ok, dut.err_bus.energy, dut.err_bus.coherent,
        dut.err_bus.prof_ok, dut.err_bus.prof_first, dut.err_bus.prof_last, dut.ctl_bus.r);
end

// -----------------------------------------------------------------------------
// Initial state
// -----------------------------------------------------------------------------
// Variables start random in simulation, so every one that a check reads before
// its sequence runs is set here. Only a commit of this include arms the
// gain-switch check, so the commits of the configuration task leave it alone.
initial begin
  extra_errors        = 0;
  flag_seen           = 0;
  drops_locked        = 0;
  commit_kind         = -1;
  commit_pending      = 1'b0;
  commits_landed      = 0;
  gain_checks         = 0;
  nco_watch           = 1'b0;
  first_window_due    = 1'b0;
  boundary_age        = 0;
  first_after_cycle   = 0;
  first_after_checked = 1'b0;
  shift_commit_due    = 1'b0;
  shift_commits       = 0;
  shift_landings      = 0;
  cross_sign          = 0;
  cross_commits       = 0;
  cross_hits          = 0;
  cross_skips         = 0;
  cross_repeats       = 0;
  cross_due           = 1'b0;
  cross_watch         = 1'b0;
end

// -----------------------------------------------------------------------------
// Sequences started by the test
// -----------------------------------------------------------------------------
task automatic extra_sequences();
  fork
    reconfig_sequence();
    port_reset_sequence();
    refuse_sequence();
    shift_commit_sequence();
    cross_commit_sequence();
  join_none
  distant_if_sequence();
  if (BRANCHES > 1) begin
    fork
      branch_events(0);
      branch_events(1);
    join_none
  end
endtask

// -----------------------------------------------------------------------------
// Symbol counters against the stream (+check_counters)
// -----------------------------------------------------------------------------
// After the drain every window counted by CNT_WINDOWS has left as one packet or
// one counted drop, and CNT_SYMBOLS equals the packets the sink accepted since
// the last reset. +expect_busy_drops asks for at least one busy drop.
localparam logic [PADDR_W-1:0] REG_CNT_SYMBOLS = 12'h304;
localparam logic [PADDR_W-1:0] REG_CNT_DROP_UNLOCK = 12'h308;
localparam logic [PADDR_W-1:0] REG_CNT_DROP_BUSY = 12'h30C;
localparam logic [PADDR_W-1:0] REG_CNT_DROP_FLUSH = 12'h310;

task automatic counter_check();
  logic [PDATA_W-1:0] windows;
  logic [PDATA_W-1:0] symbols;
  logic [PDATA_W-1:0] unlocked;
  logic [PDATA_W-1:0] busy;
  logic [PDATA_W-1:0] flushed;
  if (!$test$plusargs("check_counters")) return;
  u_apb.read(REG_CNT_WINDOWS, windows);
  u_apb.read(REG_CNT_SYMBOLS, symbols);
  u_apb.read(REG_CNT_DROP_UNLOCK, unlocked);
  u_apb.read(REG_CNT_DROP_BUSY, busy);
  u_apb.read(REG_CNT_DROP_FLUSH, flushed);
  $display("tb: counters: %0d windows, %0d symbols, drops %0d unlocked, %0d busy, %0d flushed",
           windows, symbols, unlocked, busy, flushed);
  $display("tb: sink: %0d packets", u_sink.packets);
  if (windows != symbols + unlocked + busy + flushed) begin
    $display("tb: ERROR %0d windows counted against %0d symbols and drops", windows,
             symbols + unlocked + busy + flushed);
    extra_errors++;
  end
  if (longint'(symbols) != u_sink.packets) begin
    $display("tb: ERROR CNT_SYMBOLS %0d, the sink accepted %0d packets", symbols, u_sink.packets);
    extra_errors++;
  end
  if ($test$plusargs("expect_busy_drops") && busy == 0) begin
    $display("tb: ERROR TREADY held low without a busy drop");
    extra_errors++;
  end
endtask

task automatic extra_report();
  counter_check();
  if (drops_locked > 0 && flag_seen == 0) begin
    $display("tb: ERROR the symbol in progress at a branch loss while locked never left");
    extra_errors++;
  end
  if ($test$plusargs("commit_on_shift")) begin
    $display("tb: %0d commits requested with a shift pending, %0d landed with the shift",
             shift_commits, shift_landings);
    if (shift_landings == 0) begin
      $display("tb: ERROR no commit landed together with a window shift");
      extra_errors++;
    end
  end
  if (cross_sign != 0) begin
    $display("tb: %0d commits aimed at a %0s, %0d hit, %0d skips and %0d repeats in the run",
             cross_commits, cross_name(), cross_hits, cross_skips, cross_repeats);
    if (cross_hits == 0) begin
      $display("tb: ERROR no commit landed in a window with the aimed Farrow %0s", cross_name());
      extra_errors++;
    end
  end
  if (cfg_change_sample.size() > 0) begin
    $display("tb: %0d changes written, %0d commits landed, %0d gain switches checked",
             cfg_change_sample.size(), commits_landed, gain_checks);
    if (commits_landed < cfg_change_sample.size()) begin
      $display("tb: ERROR fewer landings than changes");
      extra_errors++;
    end
  end
  if (flag_due.size() > 0)
    $display("tb: %0d of %0d chosen symbols seen on the stream", flag_seen, flag_due.size());
endtask
