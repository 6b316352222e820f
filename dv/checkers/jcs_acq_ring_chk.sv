// =============================================================================
// jcs_acq_ring_chk.sv : pair order behind the state rings
// =============================================================================
module jcs_acq_ring_chk #(
  parameter int NUM_PAIRS = 12
) (
  input logic       clk,
  input logic       rst_n,
  input logic       flush,
  input logic       visit_valid,
  input logic [3:0] visit_pair,
  input logic       rest
);

  // Pair expected at the next visit
  logic [3:0] expected;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected <= '0;
    end else if (visit_valid) begin
      expected <= (visit_pair == 4'(NUM_PAIRS - 1)) ? '0 : visit_pair + 1'b1;
    end
  end

  // A ring holds pair p at its head only if every sample visits all pairs in
  // order on consecutive cycles.
  a_pair_order : assert property (@(posedge clk) disable iff (!rst_n || flush)
    visit_valid |-> (visit_pair == expected))
    else $error("jcs_acq: pair %0d visited, %0d expected", visit_pair, expected);

  a_pairs_back_to_back : assert property (@(posedge clk) disable iff (!rst_n || flush)
    (expected != '0) |-> visit_valid)
    else $error("jcs_acq: gap after pair %0d of a sample", expected - 1'b1);

  // Every ring rests, pair p at entry p, when a sample starts
  a_rest_at_start : assert property (@(posedge clk) disable iff (!rst_n || flush)
    (visit_valid && visit_pair == '0) |-> rest)
    else $error("jcs_acq: state ring still turning at the start of a sample");

endmodule

bind jcs_acq_corr jcs_acq_ring_chk u_ring_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .visit_valid (dlt_valid),
  .visit_pair  (dlt_pair),
  .rest        (1'b1)
);

bind jcs_acq_peak jcs_acq_ring_chk u_ring_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .visit_valid (met_valid),
  .visit_pair  (met_pair),
  .rest        (!s1_valid && !s2_valid && visit == '0)
);
