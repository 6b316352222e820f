// =============================================================================
// jcs_loop_formal.sv : loop actuator timing proof
// =============================================================================
module jcs_loop_formal
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Every input of the interfaces is left undriven and made free by the script
  jcs_cfg_if  cfg ();
  jcs_acq_if  acq ();
  jcs_sync_if sync ();
  jcs_err_if  err ();
  jcs_ctl_if  ctl ();
  jcs_stat_if stat ();

  jcs_loop u_loop (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .acq  (acq),
      .sync (sync),
      .err  (err),
      .ctl  (ctl),
      .stat (stat)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Properties inside jcs_loop
// -----------------------------------------------------------------------------
module jcs_loop_props
  import jcs_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input sync_state_e               state,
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
    input logic                      err_late,
    input logic                      calc_start,
    input logic        [ GAIN_W-1:0] gains_r_k,
    input logic        [ GAIN_W-1:0] acq_r_k
);

  // jcs_pilot delivers one error record per window, so at most one between
  // two boundaries, and records come a symbol apart, long after the
  // controller has finished with the previous one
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

  always_comb begin
    if (rst_n && record_seen && !boundary) begin
      assume (!err_valid);
    end
    if (rst_n && (err_pending || calc_wait)) begin
      assume (!err_valid);
    end
  end

  logic                      past_valid = 1'b0;
  logic                      past_rst_n;
  logic                      past_at_boundary;
  logic                      past_search;
  logic                      past_confirmed;
  logic                      past_cmd_hold;
  logic signed [  NCO_W-1:0] past_nco;
  logic signed [ RATE_W-1:0] past_rate;
  logic signed [ TERR_W-1:0] past_r;
  logic signed [SHIFT_W-1:0] past_shift;
  logic signed [ STEP_W-1:0] past_step;
  logic                      past_take_track;
  logic        [ GAIN_W-1:0] past_acq_r_k;

  always_ff @(posedge clk) begin
    past_valid       <= 1'b1;
    past_rst_n       <= rst_n;
    past_at_boundary <= boundary;
    past_search      <= enter_search;
    past_confirmed   <= confirmed;
    past_cmd_hold    <= cmd_valid && !boundary && !enter_search;
    past_nco         <= nco_corr;
    past_rate        <= rate;
    past_r           <= r;
    past_shift       <= shift;
    past_step        <= step;
    past_take_track  <= calc_start && (state == ST_TRACK);
    past_acq_r_k     <= acq_r_k;
  end

  always_ff @(posedge clk) begin
    if (past_valid && rst_n && past_rst_n) begin
      // Actuators move only at a boundary, a confirmation or a return to SEARCH
      assert (rate == past_rate || past_at_boundary || past_search);
      assert (r == past_r || past_at_boundary || past_search);
      assert (nco_corr == past_nco || past_at_boundary || past_search || past_confirmed);

      // A window command is held until the boundary that applies it
      assert (!past_cmd_hold || (cmd_valid && shift == past_shift && step == past_step));
      assert (!past_at_boundary || !cmd_valid);

      // Guard centering in TRACK takes the acquisition r_k
      assert (!past_take_track || gains_r_k == past_acq_r_k);
    end
    if (past_valid && rst_n) begin
      assert (state == ST_SEARCH || state == ST_FREQ || state == ST_PHASE || state == ST_TRACK
              || state == ST_LOCKED);
      assert (cmd_valid || (shift == '0 && step == '0));
      assert (!cmd_valid || state == ST_TRACK || state == ST_LOCKED);
      assert (!calc_wait || state == ST_TRACK || state == ST_LOCKED);
      assert (!cmd_valid || (record_seen && !err_pending && !calc_wait));
      assert (!(err_pending || calc_wait) || err_late || record_seen);
      assert (!(err_pending && calc_wait));
    end
  end

endmodule

bind jcs_loop jcs_loop_props u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state_q),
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
    .err_late    (err_late_q),
    .calc_start  (calc_start),
    .gains_r_k   (gains_q.r_k),
    .acq_r_k     (cfg.cfg.gain_acq.r_k)
);
