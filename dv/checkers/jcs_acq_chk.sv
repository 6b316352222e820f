// =============================================================================
// jcs_acq_chk.sv : assertions of the acquisition unit and window generator
// =============================================================================
module jcs_acq_chk
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic corr_sample,
    input logic corr_busy,
    input logic confirmed,
    input logic change,
    input logic win_valid,
    input logic win_first,
    input logic win_last,
    input logic [MAX_BRANCHES-1:0] win_abort,
    input logic [BIN_W-1:0] win_index,
    input logic boundary,
    input logic collecting,
    input logic running,
    input logic signed [SHIFT_W-1:0] shift_applied,
    input guard_e guard,
    input mode_e mode,
    input logic dropout,
    input logic run,
    input logic member_empty,
    input logic cut
);

  // DR-7: every sample's delay-memory accesses end before the next sample
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush) corr_sample |-> !corr_busy)
  else $error("jcs_acq: sample arrived while the previous one's accesses are pending");

  a_confirm_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(confirmed && change))
  else $error("jcs_acq: confirmed and change in one cycle");

  a_window_running :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> running)
  else $error("jcs_acq: window sample while the generator is stopped");

  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && win_first |-> win_index == '0)
  else $error("jcs_acq: first beat with a nonzero index");

  a_last_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_valid |-> win_last == (win_index == BIN_W'(fft_size(
      mode
  ) - 1'b1)))
  else $error("jcs_acq: last flag at the wrong index");

  // DR-5: negative shifts are clipped at -Ng
  a_shift_clip :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary |-> shift_applied >= -signed'({1'b0, guard_len(
      mode, guard
  )}))
  else $error("jcs_acq: applied shift below -Ng");

  // An abort ends a window like a boundary, inside the collecting span
  a_abort_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) win_abort != '0 |-> collecting && running)
  else $error("jcs_acq: window aborted outside the collecting span");

  a_boundary_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> collecting)
  else $error("jcs_acq: boundary outside a window");

  // A run never outlives its last branch
  a_run_member :
  assert property (@(posedge clk) disable iff (!rst_n || flush) run |-> !member_empty)
  else $error("jcs_acq: running with no branch left in the running set");

  // A window completed on a branch gets its boundary in the cycle after
  a_dropout_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    dropout |=> (boundary || !collecting && !running) ##1 !collecting && !running)
  else $error("jcs_acq: window generator still running after the end of the run");

  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !boundary)
  else $error("jcs_acq: a window both cut and ended at a boundary");

endmodule

bind jcs_acq jcs_acq_chk u_acq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .corr_sample  (corr_sample),
    .corr_busy    (corr_busy),
    .confirmed    (acq.confirmed),
    .change       (acq.change),
    .win_valid    (win.valid),
    .win_first    (win.first),
    .win_last     (win.last),
    .win_abort    (win.abort),
    .win_index    (win.index),
    .boundary     (sync.boundary),
    .collecting   (sync.collecting),
    .running      (sync.running),
    .shift_applied(sync.shift_applied),
    .guard        (sync.guard),
    .mode         (sync.mode),
    .dropout      (acq.dropout),
    .run          (state == ACQ_RUN),
    .member_empty (member == '0),
    .cut          (window_cut)
);
