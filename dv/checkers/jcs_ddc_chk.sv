// =============================================================================
// jcs_ddc_chk.sv : cadence, schedule and output checks for jcs_ddc
// =============================================================================
module jcs_ddc_chk
  import jcs_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable,
    input logic                     fs_valid,
    input logic                     fs_lost,
    input logic                     lost,
    input logic                     accept,
    input logic                     mixer_busy,
    input logic                     fir1_trigger,
    input logic                     fir1_idle,
    input logic                     fir2_trigger,
    input logic                     fir2_idle,
    input logic                     farrow_input,
    input logic        [       2:0] farrow_wait,
    input logic                     farrow_settled,
    input logic signed [STEP_W+1:0] farrow_pending,
    input logic                     restart,
    input logic                     land,
    input logic        [ NCO_W-1:0] if_word,
    input logic signed [ NCO_W-1:0] correction,
    input logic                     boundary,
    input logic                     collecting,
    input logic        [ NCO_W-1:0] nco_word,
    input logic                     phase_valid,
    input logic        [ NCO_W-1:0] phase
);

  localparam int MIN_GAP = 24;
  localparam int PENDING_MAX = 3 * 4096;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Input schedule
  // ---------------------------------------------------------------------------
  a_mixer_free :
  assert property (accept |-> !mixer_busy)
  else $error("jcs_ddc: ADC sample accepted while the mixer holds the previous one");

  a_fir1_free :
  assert property (fir1_trigger |-> fir1_idle)
  else $error("jcs_ddc: first decimator triggered before its tap sequence ended");

  a_fir2_free :
  assert property (fir2_trigger |-> fir2_idle)
  else $error("jcs_ddc: second decimator triggered before its tap sequence ended");

  a_farrow_settled :
  assert property (farrow_input |-> farrow_settled)
  else $error("jcs_ddc: Farrow input arrived before the position update finished");

  a_farrow_advance :
  assert property (farrow_settled |-> farrow_wait inside {[1 : 4]})
  else $error("jcs_ddc: Farrow advance outside one to three input samples");

  a_pending_bound :
  assert property (farrow_pending <= PENDING_MAX && farrow_pending >= -PENDING_MAX)
  else $error("jcs_ddc: pending phase step out of range");

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_fs_gap :
  assert property (fs_valid |=> !fs_valid [* (MIN_GAP - 1)])
  else $error("jcs_ddc: fs strobes closer than %0d cycles", MIN_GAP);

  a_disabled_silent :
  assert property (!enable |=> !fs_valid)
  else $error("jcs_ddc: disabled branch delivered a sample");

  a_lost_silent :
  assert property (lost |=> !fs_valid)
  else $error("jcs_ddc: lost branch delivered a sample");

  a_lost_pulse :
  assert property (fs_lost |=> !fs_lost)
  else $error("jcs_ddc: fs.lost longer than one cycle");

  a_reset_silent :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !fs_valid && !fs_lost)
  else $error("jcs_ddc: output strobe in the cycle after reset");

  // ---------------------------------------------------------------------------
  // NCO word and phase
  // ---------------------------------------------------------------------------
  // The word is recomputed in the cycle after a boundary and while no window is
  // collected, from the nominal word (the landing value in a landing cycle) and
  // the loop's correction. The NCO registers these inputs, so the word applies
  // from the second cycle after the one that computes it. The phase is
  // cleared only by reset and soft restart and otherwise adds the word in force
  // at every accepted sample.
  localparam logic [NCO_W-1:0] IF_RESET = 32'h3000_0000;

  logic [NCO_W-1:0] nominal;
  logic [NCO_W-1:0] nominal_next;
  logic [NCO_W-1:0] word_due;
  logic [NCO_W-1:0] word;
  logic [NCO_W-1:0] phase_due;
  logic             boundary_late;
  logic             recompute;
  logic             retune_due;
  logic [NCO_W-1:0] retune_word;
  logic             retune_check;
  logic [NCO_W-1:0] retune_expect;
  logic             retune_late;
  logic [NCO_W-1:0] retune_late_expect;
  int unsigned      landings_checked;

  assign nominal_next = land ? if_word : nominal;
  assign recompute    = boundary_late || !collecting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal       <= IF_RESET;
      word_due      <= IF_RESET;
      word          <= IF_RESET;
      boundary_late <= 1'b0;
    end else begin
      boundary_late <= boundary;
      nominal       <= nominal_next;
      if (recompute) word_due <= nominal_next + correction;
      word <= word_due;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) phase_due <= '0;
    else if (accept) phase_due <= phase_due + word;
  end

  // Retune landing against the correction in force at the landing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retune_due   <= 1'b0;
      retune_check <= 1'b0;
      retune_late  <= 1'b0;
    end else begin
      if (retune_late) landings_checked <= landings_checked + 1;
      retune_late        <= retune_check;
      retune_late_expect <= retune_expect;
      retune_check       <= 1'b0;
      if (land) begin
        retune_due  <= !recompute;
        retune_word <= if_word;
      end
      if ((land || retune_due) && recompute) begin
        retune_due    <= 1'b0;
        retune_check  <= 1'b1;
        retune_expect <= (land ? if_word : retune_word) + correction;
      end
    end
  end

  initial landings_checked = 0;

  final
    if (landings_checked > 0)
      $display("jcs_ddc: NCO word checked after %0d landings", landings_checked);

  a_nco_word :
  assert property (nco_word == word)
  else $error("jcs_ddc: NCO word 0x%08h, the nominal word and correction give 0x%08h", nco_word,
              word);

  a_nco_phase :
  assert property (accept && !restart |=> restart || (phase_valid && phase == $past(phase_due)))
  else
    $error("jcs_ddc: NCO phase 0x%08h where the accumulated words give 0x%08h", phase,
           $past(phase_due));

  a_retune_keeps_correction :
  assert property (retune_late |-> nco_word == retune_late_expect)
  else
    $error("jcs_ddc: word 0x%08h after an IF retune, new IF word plus correction give 0x%08h",
           nco_word, retune_late_expect);

endmodule

bind jcs_ddc jcs_ddc_chk u_ddc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .fs_valid      (fs.valid),
    .fs_lost       (fs.lost),
    .lost          (lost),
    .accept        (accept),
    .mixer_busy    (u_mixer.issue_i || u_mixer.issue_q),
    .fir1_trigger  (u_fir1.trigger),
    .fir1_idle     (!u_fir1.busy || u_fir1.tap == u_fir1.LAST_TAP),
    .fir2_trigger  (u_fir2.trigger),
    .fir2_idle     (!u_fir2.busy || u_fir2.tap == u_fir2.LAST_TAP),
    .farrow_input  (u_farrow.in_valid),
    .farrow_wait   (u_farrow.wait_count),
    .farrow_settled(u_farrow.update[1:0] == 2'b00),
    .farrow_pending(u_farrow.pending),
    .restart       (cfg.restart),
    .land          (cfg.land),
    .if_word       (cfg.cfg.if_word),
    .correction    (ctl.nco_corr),
    .boundary      (sync.boundary),
    .collecting    (sync.collecting),
    .nco_word      (u_nco.word),
    .phase_valid   (phase_valid),
    .phase         (phase)
);
