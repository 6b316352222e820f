// =============================================================================
// jcs_loop_act_chk.sv : actuator timing and error record spacing
// =============================================================================
module jcs_loop_act_chk
  import jcs_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enter_search,
    input logic                      boundary,
    input logic                      confirmed,
    input logic signed [  NCO_W-1:0] nco_corr,
    input logic signed [ RATE_W-1:0] rate,
    input logic signed [ TERR_W-1:0] r,
    input logic                      cmd_valid,
    input logic signed [SHIFT_W-1:0] shift,
    input logic signed [ STEP_W-1:0] step,
    input logic                      calc_wait,
    input logic                      err_valid,
    input logic                      err_pending,
    input sync_state_e               state,
    input logic                      calc_start,
    input logic        [ GAIN_W-1:0] gains_r_k,
    input logic        [ GAIN_W-1:0] acq_r_k
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic record_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_seen <= 1'b0;
    end else if (boundary) begin
      record_seen <= err_valid;
    end else if (err_valid) begin
      record_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions of the proof, checked here
  // ---------------------------------------------------------------------------
  a_one_record :
  assert property (record_seen && !boundary |-> !err_valid)
  else $error("jcs_loop: two error records between boundaries");

  a_record_idle :
  assert property (err_pending || calc_wait |-> !err_valid)
  else $error("jcs_loop: error record while the previous one is in the controller");

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_rate_moves :
  assert property ($changed(rate) |-> $past(boundary || enter_search || !rst_n))
  else $error("jcs_loop: rate changed between boundaries");

  a_r_moves :
  assert property ($changed(r) |-> $past(boundary || enter_search || !rst_n))
  else $error("jcs_loop: r changed between boundaries");

  a_nco_moves :
  assert property ($changed(nco_corr) |-> $past(boundary || enter_search || confirmed || !rst_n))
  else $error("jcs_loop: NCO correction changed between boundaries");

  a_command_held :
  assert property (cmd_valid && !boundary && !enter_search |=> cmd_valid && $stable(shift)
                   && $stable(step))
  else $error("jcs_loop: window command changed before its boundary");

  a_command_taken :
  assert property (boundary |=> !cmd_valid)
  else $error("jcs_loop: window command still valid after its boundary");

  a_track_r_k :
  assert property (calc_start && (state == ST_TRACK) |=> gains_r_k == $past(acq_r_k))
  else $error("jcs_loop: guard centering in TRACK without the acquisition r_k");

endmodule

bind jcs_loop jcs_loop_act_chk u_act_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enter_search(enter_search),
    .boundary    (sync.boundary),
    .confirmed   (acq.confirmed),
    .nco_corr    (nco_q),
    .rate        (rate_q),
    .r           (r_q),
    .cmd_valid   (cmd_valid_q),
    .shift       (cmd_shift_q),
    .step        (cmd_step_q),
    .calc_wait   (calc_wait_q),
    .err_valid   (err.valid),
    .err_pending (err_pending_q),
    .state       (state_q),
    .calc_start  (calc_start),
    .gains_r_k   (gains_q.r_k),
    .acq_r_k     (cfg.cfg.gain_acq.r_k)
);
