// =============================================================================
// jcs_pilot_chk.sv : input framing, table prefetch and record checks
// =============================================================================
module jcs_pilot_chk
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           restart,
    input logic                           car_valid,
    input logic                           car_sos,
    input logic                           car_eos,
    input logic        [    BRANCH_W-1:0] car_branch,
    input logic        [       CAR_W-1:0] car_index,
    input desc_t                          car_desc,
    input logic                           rot_valid,
    input logic                           rot_sos,
    input logic                           rot_eos,
    input logic                           err_valid,
    input logic        [MAX_BRANCHES-1:0] err_coherent,
    input logic                           err_ioff_ok,
    input logic                           err_phase_ok,
    input logic                           err_prof_ok,
    input logic signed [     SHIFT_W-1:0] err_prof_first,
    input logic signed [     SHIFT_W-1:0] err_prof_last,
    input sync_state_e                    sym_state,
    input logic        [MAX_BRANCHES-1:0] sym_branches,
    input logic                           prof_valid,
    input logic                           prof_ready,
    input logic                           prof_last,
    input logic                           front_valid,
    input logic                           table_pending,
    input logic                           head_valid,
    input logic                           sym_start,
    input logic                           late_valid,
    input logic                           scan_busy
);

  localparam int MIN_GAP = 512;
  localparam int THETA_SETTLE = 8;

  // A unit test that drives a profile into a running sweep on purpose sets
  // +pilot_profile_overlap, which turns the overlap check off
  logic overlap_allowed;

  initial overlap_allowed = $test$plusargs("pilot_profile_overlap");

  // ---------------------------------------------------------------------------
  // Input symbol tracking
  // ---------------------------------------------------------------------------
  logic                       in_symbol;
  logic                       seen_eos;
  int unsigned                since_eos;
  logic        [   CAR_W-1:0] last_index;
  logic        [BRANCH_W-1:0] last_branch;
  desc_t                      symbol_desc;
  int unsigned                symbols_in;
  int unsigned                records_out;
  int unsigned                symbols_out;
  int unsigned                symbols_read;
  int unsigned                read_at_profile;
  logic                       in_profile;
  int unsigned                since_start;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      in_symbol   <= 1'b0;
      seen_eos    <= 1'b0;
      since_eos   <= 0;
      symbols_in  <= 0;
      records_out <= 0;
      symbols_out <= 0;
      symbols_read <= 0;
      in_profile   <= 1'b0;
      since_start  <= 0;
    end else begin
      if (sym_start) begin
        since_start <= 1;
      end else if (since_start < MIN_GAP) begin
        since_start <= since_start + 1;
      end
      if (since_eos < MIN_GAP) begin
        since_eos <= since_eos + 1;
      end
      if (car_valid && car_sos) begin
        in_symbol  <= 1'b1;
        symbols_in <= symbols_in + 1;
      end
      if (car_valid && car_eos) begin
        in_symbol    <= 1'b0;
        seen_eos     <= 1'b1;
        since_eos    <= 0;
        symbols_read <= symbols_read + 1;
      end
      if (prof_valid && prof_ready) begin
        in_profile <= !prof_last;
      end
      if (err_valid) begin
        records_out <= records_out + 1;
      end
      if (rot_valid && rot_eos) begin
        symbols_out <= symbols_out + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (car_valid) begin
      last_index  <= car_index;
      last_branch <= car_branch;
    end
    if (car_valid && car_sos) begin
      symbol_desc <= car_desc;
    end
    if (prof_valid && prof_ready && !in_profile) begin
      read_at_profile <= symbols_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier stream
  // ---------------------------------------------------------------------------
  a_symbol_gap :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && car_sos && seen_eos |-> since_eos >= MIN_GAP)
  else $error("jcs_pilot: symbol starts %0d cycles after the last one ended", since_eos);

  a_sos_outside :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && car_sos |-> !in_symbol)
  else $error("jcs_pilot: start of symbol in_symbol a symbol");

  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && !car_sos && in_symbol |->
      (car_index == last_index + 1'b1) || ((car_index == last_index) && (car_branch > last_branch)))
  else $error("jcs_pilot: carrier %0d after %0d", car_index, last_index);

  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && car_sos |-> car_index == '0)
  else $error("jcs_pilot: symbol starts at carrier %0d", car_index);

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && !car_sos && in_symbol |-> car_desc == symbol_desc)
  else $error("jcs_pilot: descriptor changed in_symbol a symbol");

  a_branch_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && (BRANCHES > 1) |-> car_desc.branches[car_branch])
  else $error("jcs_pilot: carrier of branch %0d outside the branch set", car_branch);

  // The look reference of a symbol is formed at its start from the record of
  // the symbol before
  a_record_before_start :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    car_valid && car_sos |-> records_out == symbols_in)
  else $error("jcs_pilot: symbol starts before the record of the previous one");

  // The reference angle of the slope unit settles eight cycles after the
  // start from the look reference
  a_theta_settled :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    late_valid |-> !sym_start && since_start >= THETA_SETTLE)
  else $error("jcs_pilot: carrier reaches the slope unit %0d cycles after the start", since_start);

  // ---------------------------------------------------------------------------
  // Table prefetch and profile
  // ---------------------------------------------------------------------------
  a_table_ready :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    front_valid && table_pending |-> head_valid)
  else $error("jcs_pilot: continual-pilot prefetch empty while a carrier needs it");

  a_profile_idle :
  assert property (@(posedge clk) disable iff (!rst_n || restart || overlap_allowed)
    prof_valid && prof_ready |-> !scan_busy)
  else $error("jcs_pilot: delay profile arrives while the previous one is scanned");

  // The reference point of a profile is taken from the record of its source
  // symbol at the last point
  a_profile_source :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    prof_valid && prof_ready && prof_last && in_profile |-> records_out >= read_at_profile)
  else $error("jcs_pilot: profile ends before the record of its source symbol");

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !prof_ready)
  else $error("jcs_pilot: profile ready during reset");

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    err_valid |-> records_out < symbols_in)
  else $error("jcs_pilot: more error records than symbols");

  a_coherent_in_set :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    err_valid |-> (err_coherent & ~sym_branches) == '0)
  else $error("jcs_pilot: coherent flag %b outside the branch set %b", err_coherent, sym_branches);

  a_ioff_state :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    err_valid && err_ioff_ok |-> sym_state == ST_FREQ)
  else $error("jcs_pilot: ioff_ok outside FREQ");

  a_phase_state :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    err_valid && err_phase_ok |-> (sym_state == ST_PHASE) || (sym_state == ST_FREQ && err_ioff_ok))
  else $error("jcs_pilot: phase_ok outside PHASE or without a confident offset");

  // The reference point can lie outside the significant paths, so only the
  // order of the extents is fixed
  a_prof_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    err_valid && err_prof_ok |-> err_prof_first <= err_prof_last)
  else $error("jcs_pilot: first path %0d after the last %0d", err_prof_first, err_prof_last);

  a_rot_framing :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    rot_valid && rot_sos |-> symbols_out < symbols_in)
  else $error("jcs_pilot: rotated symbol without an input symbol");

endmodule

bind jcs_pilot jcs_pilot_chk #(
    .BRANCHES(BRANCHES)
) u_pilot_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .restart       (cfg.restart),
    .car_valid     (car.valid),
    .car_sos       (car.sos),
    .car_eos       (car.eos),
    .car_branch    (car.branch),
    .car_index     (car.index),
    .car_desc      (car.desc),
    .rot_valid     (rot.valid),
    .rot_sos       (rot.sos),
    .rot_eos       (rot.eos),
    .err_valid     (err.valid),
    .err_coherent  (err.coherent),
    .err_ioff_ok   (err.ioff_ok),
    .err_phase_ok  (err.phase_ok),
    .err_prof_ok   (err.prof_ok),
    .err_prof_first(err.prof_first),
    .err_prof_last (err.prof_last),
    .sym_state     (sym.state),
    .sym_branches  (sym.desc.branches),
    .prof_valid    (prof.valid),
    .prof_ready    (prof.ready),
    .prof_last     (prof.last),
    .front_valid   (c6_valid),
    .table_pending (table_pending),
    .head_valid    (head_valid),
    .sym_start     (sym_start),
    .late_valid    (late_valid),
    .scan_busy     (u_scan.state != u_scan.SCAN_IDLE && u_scan.state != u_scan.SCAN_COLLECT)
);
