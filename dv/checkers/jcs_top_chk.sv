// =============================================================================
// jcs_top_chk.sv : top-level stream, reset and synchronization invariants
// =============================================================================
module jcs_top_chk
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic        [    BRANCHES-1:0] adc_valid,
    input logic        [     TDATA_W-1:0] m_axis_tdata,
    input logic        [     TUSER_W-1:0] m_axis_tuser,
    input logic                           m_axis_tlast,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic                           psel,
    input logic                           penable,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq,
    input sync_state_e                    state,
    input logic signed [      TERR_W-1:0] guard_offset,
    input mode_e                          sync_mode,
    input guard_e                         sync_guard,
    input logic                           running,
    input logic                           collecting,
    input logic                           boundary,
    input logic                           land,
    input logic                           restart,
    input logic        [MAX_BRANCHES-1:0] win_abort,
    input logic                           win_valid,
    input logic                           win_first,
    input logic                           win_last,
    input logic        [    BRANCH_W-1:0] win_branch,
    input desc_t                          win_desc,
    input logic                           car_valid,
    input logic                           car_sos,
    input logic        [    BRANCH_W-1:0] car_branch,
    input logic        [       CAR_W-1:0] car_index,
    input logic signed [       FFT_W-1:0] car_i,
    input logic signed [       FFT_W-1:0] car_q,
    input logic        [       EXP_W-1:0] car_exponent,
    input desc_t                          car_desc,
    input logic                           drop_unlocked,
    input logic                           drop_busy,
    input logic                           drop_flush,
    input logic                           overrun,
    input logic                           pass_event
);

  localparam longint MAX_IN_FLIGHT = 6;

  int unsigned errors;

  // ---------------------------------------------------------------------------
  // Stream handshake
  // ---------------------------------------------------------------------------
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else begin
    errors++;
    $error("top: TVALID dropped before the handshake");
  end

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else begin
    errors++;
    $error("top: stream payload changed before the handshake");
  end

  a_tdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tdata[TDATA_W-1:44] == '0)
  else begin
    errors++;
    $error("top: TDATA[63:44] not zero");
  end

  // ---------------------------------------------------------------------------
  // Reset and known outputs
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else begin
    errors++;
    $error("top: TVALID high in reset");
  end

  a_reset_apb :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else begin
    errors++;
    $error("top: PREADY high in reset");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axis_tvalid, pready, irq}))
  else begin
    errors++;
    $error("top: unknown TVALID, PREADY or IRQ");
  end

  a_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else begin
    errors++;
    $error("top: unknown stream payload");
  end

  a_known_apb :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ))
  else begin
    errors++;
    $error("top: unknown PSLVERR");
  end

  // ---------------------------------------------------------------------------
  // Commits land only at a boundary or between windows
  // ---------------------------------------------------------------------------
  // A window is open from its first beat to its boundary pulse, and an abort
  // or a soft restart closes it.
  logic window_open;

  always @(posedge clk) begin
    if (!rst_n || restart || boundary || (|win_abort)) window_open <= 1'b0;
    else if (win_valid && win_first) window_open <= 1'b1;
  end

  a_land_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> boundary || !window_open)
  else begin
    errors++;
    $error("top: commit landed inside a window");
  end

  a_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> collecting && running)
  else begin
    errors++;
    $error("top: window open while sync.collecting or sync.running is low");
  end

  // ---------------------------------------------------------------------------
  // Every complete window leaves as one output symbol or one counted drop
  // ---------------------------------------------------------------------------
  // A window counts from its last beat, so a partial window that is aborted is
  // not a symbol. jcs_fft ignores a beat in the cycle of a soft restart. A
  // window that has not reached jcs_eq (stat.ev_pass) at a soft restart is a
  // flushed drop.
  longint entered;
  longint delivered;
  longint dropped;
  longint flight;

  function automatic logic [BRANCH_W-1:0] highest(logic [MAX_BRANCHES-1:0] set);
    for (int b = MAX_BRANCHES - 1; b >= 0; b--) if (set[b]) return BRANCH_W'(b);
    return '0;
  endfunction

  function automatic logic [BRANCH_W-1:0] lowest(logic [MAX_BRANCHES-1:0] set);
    for (int b = 0; b < MAX_BRANCHES; b++) if (set[b]) return BRANCH_W'(b);
    return '0;
  endfunction

  always @(posedge clk) begin
    logic window_in;
    window_in = win_valid && win_last && win_branch == highest(win_desc.branches) && !restart;
    if (!rst_n) begin
      entered   <= 0;
      delivered <= 0;
      dropped   <= 0;
      flight    <= 0;
    end else begin
      if (window_in) entered <= entered + 1;
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) delivered <= delivered + 1;
      dropped <= dropped + longint'(drop_unlocked) + longint'(drop_busy) + longint'(drop_flush)
          + longint'(overrun) + (restart ? flight : 0);
      if (restart) flight <= 0;
      else flight <= flight + longint'(window_in) - longint'(pass_event);
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    delivered + dropped <= entered && entered - delivered - dropped <= MAX_IN_FLIGHT)
  else begin
    errors++;
    $error("top: %0d windows in, %0d symbols out, %0d drops", entered, delivered, dropped);
  end

  // Call after the input has stopped and the pipeline has drained.
  task automatic final_check();
    if (entered != delivered + dropped) begin
      errors++;
      $error("top: %0d windows in, %0d symbols out, %0d drops after draining", entered, delivered,
             dropped);
    end
    $display("top: %0d windows in, %0d symbols out, %0d drops", entered, delivered, dropped);
    $display("top: %0d locked windows checked against the ISI-free region", isi_checked);
  endtask

  // ---------------------------------------------------------------------------
  // Locked window start inside the ISI-free region of the truth
  // ---------------------------------------------------------------------------
  // A delay step in the channel moves the region under a locked window, so the
  // symbols from a step (+isi_exempt_from, a transmitted symbol) for the
  // settling time of the use cases (+isi_exempt_count) are left out.
  real    isi_lo       [$];
  real    isi_hi       [$];
  real    useful       [$];
  real    span         [$];
  real    ddc_delay;
  real    tolerance;
  longint strobes;
  int     win_fd;
  int     fft_fd;
  int     isi_checked;
  int     exempt_from;
  int     exempt_count;

  initial begin
    string path;
    int    fd;
    int    count;
    int    index;
    int    mode;
    int    guard;
    int    n;
    int    ng;
    real   guard_start;
    real   useful_start;
    real   lo;
    real   hi;
    string line;
    errors      = 0;
    isi_checked = 0;
    win_fd      = 0;
    fft_fd      = 0;
    if (!$value$plusargs("ddc_delay=%f", ddc_delay)) ddc_delay = 0.0;
    if (!$value$plusargs("isi_tolerance=%f", tolerance)) tolerance = 8.0;
    if (!$value$plusargs("isi_exempt_from=%d", exempt_from)) exempt_from = -1;
    if (!$value$plusargs("isi_exempt_count=%d", exempt_count)) exempt_count = 0;
    if ($value$plusargs("truth=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "top: cannot open %s", path);
      while (!$feof(
          fd
      )) begin
        count = $fgets(line, fd);
        if (count == 0 || line.len() == 0 || line[0] == "#") continue;
        count = $sscanf(
            line,
            "%d %d %d %d %d %f %f %f %f",
            index,
            mode,
            guard,
            n,
            ng,
            guard_start,
            useful_start,
            lo,
            hi
        );
        if (count != 9) continue;
        isi_lo.push_back(lo);
        isi_hi.push_back(hi);
        useful.push_back(useful_start);
        span.push_back(4.0 * real'(n + ng));
      end
      $fclose(fd);
    end
    if ($value$plusargs("windump=%s", path)) win_fd = $fopen(path, "w");
    if ($value$plusargs("fftdump=%s", path)) fft_fd = $fopen(path, "w");
  end

  // ADC samples are counted from the first strobe of the run, across resets,
  // because the truth is indexed by the sample file. The strobe seen at the
  // first edge is the ADC model's random initial value, so it is not counted.
  bit counting;

  // Slots without a strobe on any branch, added by the testbench when every
  // branch stops, because the truth keeps counting the samples of the file.
  longint skipped;

  task automatic skip_samples(input longint count);
    skipped = skipped + count;
  endtask

  function automatic longint adc_sample();
    return strobes + skipped;
  endfunction

  initial begin
    strobes  = 0;
    skipped  = 0;
    counting = 1'b0;
  end

  always @(posedge clk) begin
    counting <= 1'b1;
    if (counting && |adc_valid) strobes <= strobes + 1;
  end

  sync_state_e state_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_seen <= ST_SEARCH;
    end else begin
      state_seen <= state;
      if (state == ST_LOCKED && state_seen != ST_LOCKED)
        $display(
            "top: LOCKED at ADC sample %0d, mode %0d guard %0d", adc_sample(), sync_mode, sync_guard
        );
      if (state != ST_LOCKED && state_seen == ST_LOCKED)
        $display("top: lock lost at ADC sample %0d", adc_sample());
      if (state == ST_SEARCH && state_seen != ST_SEARCH)
        $display("top: SEARCH from state %0d at ADC sample %0d", int'(state_seen), adc_sample());
    end
  end

  function automatic int nearest(real position);
    int  best = 0;
    real distance;
    for (int s = 0; s < useful.size(); s++) begin
      distance = useful[s] - position;
      if (distance < 0.0) distance = -distance;
      if (s == 0 || distance < (useful[best] > position ? useful[best] - position
                                                         : position - useful[best]))
        best = s;
    end
    return best;
  endfunction

  // Fields go through locals of their own width before they are printed.
  always @(posedge clk) begin
    real                       start;
    int                        s;
    logic signed [SHIFT_W-1:0] shift;
    logic        [  ACC_W-1:0] acc;
    if (rst_n && win_valid && win_first && win_branch == lowest(win_desc.branches)) begin
      start = real'(adc_sample() - 1) - ddc_delay;
      shift = win_desc.shift;
      acc   = win_desc.acc;
      if (win_fd != 0)
        $fdisplay(
            win_fd,
            "%0d %0d %.1f %0d %0d %0d",
            int'(win_desc.symbol),
            int'(state),
            start,
            int'(shift),
            int'(acc),
            int'(guard_offset)
        );
      s = useful.size() > 0 ? nearest(start) : 0;

      // Windows past the end of the stimulus belong to no symbol of the truth.
      if (state == ST_LOCKED && useful.size() > 0 && start < useful[s] + span[s]
          && !(s >= exempt_from && s < exempt_from + exempt_count)) begin
        isi_checked++;
        if (start < isi_lo[s] - tolerance || start > isi_hi[s] + tolerance) begin
          errors++;
          $error("top: locked window %0d starts at ADC sample %.1f, ISI-free region %.1f to %.1f",
                 win_desc.symbol, start, isi_lo[s], isi_hi[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FFT output record for the timing measurement
  // ---------------------------------------------------------------------------
  // Each carrier line carries the guard offset r in force at the first carrier
  // of its symbol, the value jcs_pilot latches for that symbol's timing error.
  logic signed [TERR_W-1:0] sos_offset;

  always @(posedge clk) begin
    logic        [ SYM_W-1:0] symbol;
    logic signed [TERR_W-1:0] offset;
    symbol = car_desc.symbol;
    offset = (car_valid && car_sos) ? guard_offset : sos_offset;
    if (car_valid && car_sos) sos_offset <= guard_offset;
    if (rst_n && car_valid && fft_fd != 0)
      $fdisplay(
          fft_fd,
          "%0d %0d %0d %0d %0d %0d %0d %0d",
          int'(symbol),
          int'(car_branch),
          int'(car_index),
          int'(car_i),
          int'(car_q),
          int'(car_exponent),
          int'(state),
          int'(offset)
      );
  end

  final begin
    if (win_fd != 0) $fclose(win_fd);
    if (fft_fd != 0) $fclose(fft_fd);
  end

endmodule

bind jcs_ofdm jcs_top_chk #(
    .BRANCHES(BRANCHES)
) u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_valid    (adc_valid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .state        (ctl_bus.state),
    .guard_offset (ctl_bus.r),
    .sync_mode    (sync_bus.mode),
    .sync_guard   (sync_bus.guard),
    .running      (sync_bus.running),
    .collecting   (sync_bus.collecting),
    .boundary     (sync_bus.boundary),
    .land         (cfg_bus.land),
    .restart      (cfg_bus.restart),
    .win_abort    (win_bus.abort),
    .win_valid    (win_bus.valid),
    .win_first    (win_bus.first),
    .win_last     (win_bus.last),
    .win_branch   (win_bus.branch),
    .win_desc     (win_bus.desc),
    .car_valid    (car_bus.valid),
    .car_sos      (car_bus.sos),
    .car_branch   (car_bus.branch),
    .car_index    (car_bus.index),
    .car_i        (car_bus.i),
    .car_q        (car_bus.q),
    .car_exponent (car_bus.exponent),
    .car_desc     (car_bus.desc),
    .drop_unlocked(stat_bus.ev_drop_unlocked),
    .drop_busy    (stat_bus.ev_drop_busy),
    .drop_flush   (stat_bus.ev_drop_flush),
    .overrun      (stat_bus.ev_overrun),
    .pass_event   (stat_bus.ev_pass)
);
