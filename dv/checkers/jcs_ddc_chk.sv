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
    input logic signed [STEP_W+1:0] farrow_pending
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
    .farrow_pending(u_farrow.pending)
);
