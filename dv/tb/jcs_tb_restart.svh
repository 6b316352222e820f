// =============================================================================
// jcs_tb_restart.svh : soft restarts timed from a window boundary
// =============================================================================
// Included inside tb_top after jcs_tb_events.svh, whose registers and tasks it
// uses.

int unsigned restart_errors;

// -----------------------------------------------------------------------------
// Soft restarts after a boundary (+window_restart)
// -----------------------------------------------------------------------------
// +window_restart=<state>:<offset>:<in flight>[:<skip>][,...] lists the
// restarts in order. For each one the sequence waits for SYNC_STATUS to show
// the state, then polls CNT_WINDOWS back to back and lets <skip> steps pass
// (none if omitted). The restart is written <offset> cycles after the poll
// that sees the next step, which is at most a few cycles after the boundary. The counters are read just before the write, and the windows
// counted but neither put out nor dropped must equal <in flight>, so a restart
// meant for a window inside jcs_fft or jcs_pilot (1) and one with nothing in
// flight (0) are told apart. An x leaves that count unchecked, for a restart
// aimed at the boundary itself. The state at that read must be the one asked
// for.
//
// Once the flush has settled, the counters must show the same shortfall as
// before the restart, less the windows that were in flight. LOCKED must follow
// within +restart_relock symbol periods, except where the next restart waits
// for an earlier state of the new acquisition. The files stop
// +restart_packets packets after the last LOCKED.
// Six reads and the write before the restart, about two cycles each
localparam longint RESTART_LEAD = 14;
localparam longint RESTART_SETTLE = 20_000;
localparam longint RESTART_POLL = 64;

int          restart_state     [$];
int          restart_shortfall;
longint      restart_offset    [$];
int          restart_in_flight [$];
int          restart_skip      [$];
int unsigned restarts_done;
int unsigned restarts_relocked;
int unsigned relock_due;

// One state:offset:in-flight[:skip] item of the list
function automatic bit parse_restart(input string item);
  int     fields[4];
  int     field;
  longint value;
  bit     digits;
  field  = 0;
  value  = 0;
  digits = 1'b0;
  for (int i = 0; i <= item.len(); i++) begin
    if (i == item.len() || item.getc(i) == ":") begin
      if (!digits || field > 3) return 1'b0;
      fields[field] = int'(value);
      field++;
      value  = 0;
      digits = 1'b0;
    end else if (field == 2 && item.getc(i) == "x" && !digits) begin
      value  = -1;
      digits = 1'b1;
    end else if (item.getc(i) >= "0" && item.getc(i) <= "9" && value >= 0) begin
      value  = 10 * value + longint'(item.getc(i) - "0");
      digits = 1'b1;
    end else begin
      return 1'b0;
    end
  end
  if (field < 3) return 1'b0;
  restart_state.push_back(fields[0]);
  restart_offset.push_back(longint'(fields[1]));
  restart_in_flight.push_back(fields[2]);
  restart_skip.push_back(field > 3 ? fields[3] : 0);
  return 1'b1;
endfunction

function automatic void parse_restarts(input string list);
  int start;
  start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list.getc(i) == ",") begin
      if (!parse_restart(list.substr(start, i - 1)))
        $fatal(1, "tb: +window_restart item '%s' is not state:offset:in-flight[:skip]",
               list.substr(start, i - 1));
      start = i + 1;
    end
  end
endfunction

// Windows counted that have neither left as a symbol nor as a drop
task automatic counter_shortfall(output longint windows, output longint shortfall);
  logic [PDATA_W-1:0] counted;
  logic [PDATA_W-1:0] symbols;
  logic [PDATA_W-1:0] unlocked;
  logic [PDATA_W-1:0] busy;
  logic [PDATA_W-1:0] flushed;
  u_apb.read(REG_CNT_WINDOWS, counted);
  u_apb.read(REG_CNT_SYMBOLS, symbols);
  u_apb.read(REG_CNT_DROP_UNLOCK, unlocked);
  u_apb.read(REG_CNT_DROP_BUSY, busy);
  u_apb.read(REG_CNT_DROP_FLUSH, flushed);
  windows   = longint'(counted);
  shortfall = longint'(counted) - longint'(symbols) - longint'(unlocked) - longint'(busy)
      - longint'(flushed);
endtask

task automatic wait_state(input int state, input longint limit, output bit reached);
  logic   [PDATA_W-1:0] status;
  longint               from;
  from    = cycles;
  reached = 1'b0;
  while (!reached && cycles < from + limit && !g_adc[0].u_adc.done) begin
    u_apb.read(REG_SYNC_STATUS, status);
    if (int'(status[2:0]) == state) reached = 1'b1;
    else repeat (RESTART_POLL) @(posedge clk);
  end
endtask

task automatic window_restart_one(input int index);
  logic   [PDATA_W-1:0] status;
  logic   [PDATA_W-1:0] count_was;
  logic   [PDATA_W-1:0] count_now;
  longint               period;
  longint               stepped;
  longint               written;
  longint               windows;
  longint               shortfall;
  longint               settled;
  longint               windows_after;
  real                  relock_limit;
  bit                   reached;
  int                   state;
  int                   in_flight;

  period = 6 * symbol_samples();
  if (!$value$plusargs("restart_relock=%f", relock_limit)) relock_limit = 12.0;

  // Target state, then the next boundary
  wait_state(restart_state[index], 40 * period, reached);
  if (!reached) begin
    $display("tb: ERROR restart %0d: state %0d not reached", index, restart_state[index]);
    restart_errors++;
    return;
  end
  u_apb.read(REG_CNT_WINDOWS, count_now);
  for (int step = 0; step <= restart_skip[index]; step++) begin
    count_was = count_now;
    do begin
      u_apb.read(REG_CNT_WINDOWS, count_now);
    end while (count_now == count_was && !g_adc[0].u_adc.done);
  end
  stepped = cycles;

  // Counters and state just before the write
  while (cycles + RESTART_LEAD < stepped + restart_offset[index]) @(posedge clk);
  u_apb.read(REG_SYNC_STATUS, status);
  counter_shortfall(windows, shortfall);
  u_apb.write(REG_CMD, 32'(1 << CMD_RESTART));
  written = cycles;
  u_score.new_run(1'b0);
  restarts_done++;
  state     = int'(status[2:0]);
  in_flight = int'(shortfall) - restart_shortfall;
  $display("tb: restart %0d written %0d cycles after CNT_WINDOWS stepped to %0d, state %0d, %0d windows in flight, cycle %0d",
           index, written - stepped, count_now, state, in_flight, written);
  if (state != restart_state[index]
      || (restart_in_flight[index] >= 0 && in_flight != restart_in_flight[index])) begin
    $display("tb: ERROR restart %0d was to come in state %0d with %0d windows in flight",
             index, restart_state[index], restart_in_flight[index]);
    restart_errors++;
  end

  // Accounts once the flush has settled
  repeat (RESTART_SETTLE) @(posedge clk);
  counter_shortfall(windows_after, settled);
  $display("tb: restart %0d: CNT_WINDOWS %0d, %0d windows neither put out nor dropped %0d cycles later",
           index, windows_after, settled - restart_shortfall, RESTART_SETTLE);
  if (settled != restart_shortfall) begin
    $display("tb: ERROR restart %0d in state %0d, %0d cycles after a boundary: CNT_WINDOWS %0d against %0d symbols and drops, %0d windows lost",
             index, state, written - stepped, windows_after, windows_after - settled,
             settled - restart_shortfall);
    restart_errors++;
  end
  restart_shortfall = int'(settled);

  // Acquisition again, unless the next restart is meant for an earlier state
  if (index + 1 < restart_state.size() && restart_state[index+1] != int'(ST_LOCKED)) begin
    $display("tb: restart %0d: the next restart waits for state %0d of the new acquisition",
             index, restart_state[index+1]);
    return;
  end
  relock_due++;
  wait_state(int'(ST_LOCKED), longint'(relock_limit * real'(period)) + 2 * period, reached);
  if (!reached) begin
    $display("tb: ERROR restart %0d: not LOCKED again", index);
    restart_errors++;
    return;
  end
  restarts_relocked++;
  $display("tb: restart %0d: LOCKED again %.2f symbol periods after the write, limit %.1f",
           index, real'(cycles - written) / real'(period), relock_limit);
  if (real'(cycles - written) > relock_limit * real'(period)) begin
    $display("tb: ERROR restart %0d: LOCKED again late", index);
    restart_errors++;
  end
endtask

task automatic window_restart_sequence();
  string  list;
  int     packets;
  longint seen;
  if (!$value$plusargs("window_restart=%s", list)) return;
  if (!$value$plusargs("restart_packets=%d", packets)) packets = 3;
  parse_restarts(list);
  restart_shortfall = 0;
  for (int i = 0; i < restart_state.size(); i++) window_restart_one(i);

  seen = u_sink.packets;
  wait (u_sink.packets >= seen + longint'(packets) || g_adc[0].u_adc.done);
  if (!g_adc[0].u_adc.done) begin
    $display("tb: ADC files stopped %0d packets after the last LOCKED, cycle %0d", packets,
             cycles);
    stop_files();
  end
endtask

task automatic restart_report();
  if (restart_state.size() == 0) return;
  $display("tb: %0d of %0d soft restarts written, LOCKED again after %0d of the %0d judged",
           restarts_done, restart_state.size(), restarts_relocked, relock_due);
  if (restarts_done != restart_state.size() || relock_due == 0
      || restarts_relocked != relock_due) begin
    $display("tb: ERROR not every soft restart was written and followed by LOCKED");
    restart_errors++;
  end
endtask

initial begin
  restart_errors    = 0;
  restarts_done     = 0;
  restarts_relocked = 0;
  relock_due        = 0;
  restart_shortfall = 0;
end
