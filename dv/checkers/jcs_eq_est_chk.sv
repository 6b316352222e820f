// =============================================================================
// jcs_eq_est_chk.sv : tap ring and tap window checks
// =============================================================================
module jcs_eq_est_chk
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1,
    parameter int COUNT_W  = 12,
    parameter int RING     = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             ring_write,
    input logic [BRANCH_W-1:0]              ring_branch,
    input logic [  GRID_W-1:0]              ring_grid,
    input logic [BRANCHES-1:0][COUNT_W-1:0] wend,
    input logic [BRANCHES-1:0]              tap_shift,
    input logic                             beat_valid,
    input logic [BRANCH_W-1:0]              beat_branch,
    input logic [ COUNT_W-1:0]              beat_target
);

  logic [COUNT_W-1:0] ring_end;
  logic [COUNT_W-1:0] beat_end;
  logic               beat_shift;

  assign ring_end   = wend[ring_branch] + COUNT_W'(RING);
  assign beat_end   = wend[beat_branch];
  assign beat_shift = tap_shift[beat_branch];

  // A ring slot is written only after the value it held entered the window
  a_ring_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ring_write |-> (COUNT_W'(ring_grid) < ring_end))
  else $error("jcs_eq_est: ring slot of grid %0d overwritten before use", ring_grid);

  // Every beat finds its window at most one grid value short, and moves it
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    beat_valid |-> (beat_end == beat_target && !beat_shift)
        || (beat_shift && (beat_end + 1'b1 == beat_target)))
  else $error("jcs_eq_est: window ends at %0d, beat needs %0d", beat_end, beat_target);

endmodule

bind jcs_eq_est jcs_eq_est_chk #(
    .BRANCHES(BRANCHES),
    .COUNT_W (COUNT_W),
    .RING    (RING)
) u_est_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .ring_write (centred_valid),
    .ring_branch(centre_out_tag.branch),
    .ring_grid  (centre_out_tag.grid),
    .wend       (wend),
    .tap_shift  (tap_shift),
    .beat_valid (stage_valid[1]),
    .beat_branch(stage_beat[1].branch),
    .beat_target(s1_target)
);
