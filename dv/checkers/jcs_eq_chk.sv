// =============================================================================
// jcs_eq_chk.sv : stream, grid and pass-order checks for jcs_eq
// =============================================================================
module jcs_eq_chk
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Passes
    input logic                in_valid,
    input logic                in_sos,
    input logic                in_pass,
    input logic                accept,
    input logic [  BANK_W-1:0] in_bank,
    input logic                est_busy,
    input logic                comb_busy,
    input logic                noise_busy,
    input logic                noise_measured,
    input logic                noise_weight_top,
    input logic                sp_off_grid,
    input logic [PSHIFT_W-1:0] pilot_shift,
    input logic                grid_start,
    input logic                turn_fetch,
    input logic                turn_update,

    // Output buffer
    input logic             buffer_write,
    input logic             buffer_eop,
    input logic [CAR_W-1:0] buffer_index,

    // Stream
    input logic [TDATA_W-1:0] tdata,
    input logic [TUSER_W-1:0] tuser,
    input logic               tlast,
    input logic               tvalid,
    input logic               tready,

    // Grid
    input logic             grid_valid,
    input logic             grid_ready,
    input logic [BIN_W-1:0] grid_index,
    input logic             grid_last,
    input logic [FFT_W-1:0] grid_i,
    input logic [FFT_W-1:0] grid_q,

    // Combination set
    input logic [MAX_BRANCHES-1:0] ready_branches,
    input logic [MAX_BRANCHES-1:0] combine_branches,
    input logic [MAX_BRANCHES-1:0] branch_good,

    // Events
    input logic ev_drop_unlocked,
    input logic ev_drop_busy,

    // Pass trace (+eq_trace)
    input logic [SYM_W-1:0] trace_symbol,
    input logic [      2:0] trace_state,
    input logic [     63:0] trace_warm,
    input logic [      7:0] trace_measured,
    input logic [      7:0] trace_measure,
    input logic [     63:0] trace_mantissa,
    input logic [     63:0] trace_exponent
);

  localparam int IDX_LSB = SYM_W;

  // ---------------------------------------------------------------------------
  // AXI4-Stream
  // ---------------------------------------------------------------------------
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("jcs_eq: TVALID high in reset");

  a_grid_reset :
  assert property (@(posedge clk) !rst_n |-> !grid_valid)
  else $error("jcs_eq: grid valid high in reset");

  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("jcs_eq: stream beat changed before its handshake");

  a_tdata_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tdata[TDATA_W-1:CSI_W+2*OUT_W] == '0)
  else $error("jcs_eq: TDATA padding not zero");

  // Carriers leave in ascending order from 0, TLAST closes the packet
  logic [CAR_W-1:0] next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (tvalid && tready) begin
      next_index <= tlast ? '0 : tuser[IDX_LSB+:CAR_W] + 1'b1;
    end
  end

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tuser[IDX_LSB+:CAR_W] == next_index)
  else $error("jcs_eq: carrier %0d out of order, %0d expected", tuser[IDX_LSB+:CAR_W], next_index);

  // ---------------------------------------------------------------------------
  // Grid stream
  // ---------------------------------------------------------------------------
  a_grid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    grid_valid && !grid_ready |=> grid_valid && $stable(
      grid_index
  ) && $stable(
      grid_last
  ) && $stable(
      grid_i
  ) && $stable(
      grid_q
  ))
  else $error("jcs_eq: grid beat changed before its handshake");

  a_grid_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_valid |-> grid_last == (grid_index == BIN_W'(GRID_N - 1)))
  else $error("jcs_eq: grid last flag on index %0d", grid_index);

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  a_pass_closed :
  assert property (@(posedge clk) disable iff (!rst_n || restart) in_valid && in_sos |-> !in_pass)
  else $error("jcs_eq: a pass started before the previous one ended");

  a_pass_gap :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    accept |-> !est_busy && !comb_busy && !noise_busy)
  else $error("jcs_eq: a pass started while the previous one was in the pipeline");

  // The weight of a measured branch is a normalized mantissa
  a_weight_normalized :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    noise_measured |-> noise_weight_top)
  else $error("jcs_eq: noise weight of branch 0 not normalized");

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> in_bank < BANK_W'(NUM_BANKS))
  else $error("jcs_eq: descriptor bank %0d out of range", in_bank);

  a_sp_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) !sp_off_grid)
  else $error("jcs_eq: scattered pilot off the grid of the pilot shift");

  // The store write-back queues drain only with a pilot shift of 3 or more
  a_shift_min :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    accept |-> pilot_shift >= PSHIFT_W'(3))
  else $error("jcs_eq: pilot shift %0d below 3", pilot_shift);

  a_turn_ready :
  assert property (@(posedge clk) disable iff (!rst_n || restart) turn_fetch |-> !turn_update)
  else $error("jcs_eq: first store entry turned before its turn was ready");

  a_grid_store_settled :
  assert property (@(posedge clk) disable iff (!rst_n || restart) grid_start |-> !est_busy)
  else $error("jcs_eq: grid transfer started before the store write-back ended");

  a_combine_ready :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    accept |-> (combine_branches & ~ready_branches) == '0)
  else $error("jcs_eq: branch combined without a valid store and a noise power");

  a_combine_coherent :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    accept && ((ready_branches & branch_good) != '0) |-> (combine_branches & ~branch_good) == '0)
  else $error("jcs_eq: incoherent branch combined beside a coherent one");

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_drop_unlocked && ev_drop_busy))
  else $error("jcs_eq: one symbol counted twice");

  // Every carrier written once, in order
  logic [CAR_W-1:0] fill_index;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      fill_index <= '0;
    end else if (buffer_write) begin
      fill_index <= buffer_eop ? '0 : buffer_index + 1'b1;
    end
  end

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    buffer_write |-> buffer_index == fill_index)
  else $error("jcs_eq: carrier %0d written, %0d expected", buffer_index, fill_index);

  // ---------------------------------------------------------------------------
  // Pass trace
  // ---------------------------------------------------------------------------
  bit trace;

  initial trace = $test$plusargs("eq_trace");

  always_ff @(posedge clk) begin
    if (trace && rst_n && accept) begin
      $display(
          "eq_trace: symbol %0d state %0d warm %h measured %b measure %b usable %b good %b use %b weight %h exponent %h",
          trace_symbol, trace_state, trace_warm[15:0], trace_measured[1:0], trace_measure[1:0],
          ready_branches, branch_good, combine_branches, trace_mantissa[31:0],
          trace_exponent[19:0]);
    end
  end

endmodule

bind jcs_eq jcs_eq_chk u_eq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .restart         (cfg.restart),
    .in_valid        (in_valid),
    .in_sos          (in_sos),
    .in_pass         (in_pass),
    .accept          (accept),
    .in_bank         (in_bank),
    .est_busy        (est_busy),
    .comb_busy       (comb_busy),
    .noise_busy      (noise_busy),
    .noise_measured  (u_noise.measured[0]),
    .noise_weight_top(u_noise.weight_mantissa[0][15]),
    .sp_off_grid     (u_est.in_valid && u_est.in_sp && (u_est.beat_phase != '0)),
    .pilot_shift     (pilot_shift),
    .grid_start      (grid_start),
    .turn_fetch      (u_est.fetch_valid && (u_est.fetch_tag.grid == '0)),
    .turn_update     (accept || turn_load || turn_sum),
    .buffer_write    (u_out.write),
    .buffer_eop      (u_out.in_eop),
    .buffer_index    (u_out.in_index),
    .tdata           (m_axis_tdata),
    .tuser           (m_axis_tuser),
    .tlast           (m_axis_tlast),
    .tvalid          (m_axis_tvalid),
    .tready          (m_axis_tready),
    .grid_valid      (grid.valid),
    .grid_ready      (grid.ready),
    .grid_index      (grid.index),
    .grid_last       (grid.last),
    .grid_i          (grid.i),
    .grid_q          (grid.q),
    .ready_branches  (usable_branches),
    .combine_branches(combine_branches),
    .branch_good     (ctl.branch_good),
    .ev_drop_unlocked(stat.ev_drop_unlocked),
    .ev_drop_busy    (stat.ev_drop_busy),
    .trace_symbol    (in_symbol),
    .trace_state     (3'(ctl.state)),
    .trace_warm      (64'(warm)),
    .trace_measured  (8'(measured)),
    .trace_measure   (8'(measure_next)),
    .trace_mantissa  (64'(u_noise.weight_mantissa)),
    .trace_exponent  (64'(u_noise.weight_exponent))
);
