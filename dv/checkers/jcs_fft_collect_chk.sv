// =============================================================================
// jcs_fft_collect_chk.sv : window accounting of the FFT collector
// =============================================================================
module jcs_fft_collect_chk
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1,
    parameter int NUM_BUF  = 3,
    parameter int BUF_W    = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            restart,
    input logic                            win_valid,
    input logic                            win_first,
    input logic [          BRANCH_W-1:0]   win_branch,
    input logic                            in_valid,
    input logic                            in_first,
    input logic [          BRANCHES-1:0]   in_abort,
    input logic [          BRANCHES-1:0][1:0] col_state,
    input logic                            push,
    input logic                            fifo_full,
    input logic                            overrun,
    input logic                            job_pop,
    input logic                            job_valid,
    input logic [           NUM_BUF-1:0]   release_mask,
    input logic [           NUM_BUF-1:0][1:0] owner
);

  localparam logic [1:0] COL_BUSY = 2'd1;
  localparam logic [1:0] OWN_ENGINE = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || restart);

  // ---------------------------------------------------------------------------
  // Assumptions of the proof, checked here
  // ---------------------------------------------------------------------------
  a_pop_waiting :
  assert property (job_pop |-> job_valid)
  else $error("jcs_fft_collect: job popped from an empty queue");

  for (genvar u = 0; u < NUM_BUF; u++) begin : g_release
    a_release_own :
    assert property (release_mask[u] |-> owner[u] == OWN_ENGINE)
    else $error("jcs_fft_collect: buffer %0d released while not the engine's", u);
  end

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (push |-> !fifo_full)
  else $error("jcs_fft_collect: job queue overflow");

  // Variant S: every window becomes one job, one overrun or, aborted, nothing
  if (BRANCHES == 1) begin : g_account
    logic [3:0] held;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        held <= '0;
      end else begin
        held <= held + 4'(win_valid && win_first && win_branch == '0) - 4'(push) - 4'(overrun)
              - 4'(in_abort[0] && col_state[0] == COL_BUSY);
      end
    end

    a_accounted :
    assert property (held == 4'(in_valid && in_first) + 4'(col_state[0] == COL_BUSY) + 4'(push)
                     + 4'(overrun))
    else $error("jcs_fft_collect: %0d windows held against the collector", held);
  end

endmodule

bind jcs_fft_collect jcs_fft_collect_chk #(
    .BRANCHES(BRANCHES),
    .NUM_BUF (NUM_BUF),
    .BUF_W   (BUF_W)
) u_collect_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (restart),
    .win_valid   (win.valid),
    .win_first   (win.first),
    .win_branch  (win.branch),
    .in_valid    (in_valid),
    .in_first    (in_first),
    .in_abort    (in_abort),
    .col_state   (col_state),
    .push        (push),
    .fifo_full   (fifo_full),
    .overrun     (overrun),
    .job_pop     (job_pop),
    .job_valid   (job_valid),
    .release_mask(release_mask),
    .owner       (owner)
);
