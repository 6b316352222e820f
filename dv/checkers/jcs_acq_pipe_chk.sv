// =============================================================================
// jcs_acq_pipe_chk.sv : flush empties the acquisition pipelines
// =============================================================================
module jcs_acq_pipe_chk #(
  parameter int STAGES = 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              flush,
  input logic [STAGES-1:0] stage_valid
);

  // Nothing computed before a reset or a soft restart may reach a tracker
  // after it, so every stage is empty in the cycle that follows.
  a_flush_empties : assert property (@(posedge clk) (!rst_n || flush) |=> (stage_valid == '0))
    else $error("jcs_acq: pipeline stage valid after reset or flush (%b)", stage_valid);

endmodule

bind jcs_acq_metric jcs_acq_pipe_chk #(
  .STAGES (4)
) u_pipe_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .stage_valid ({lz_valid, nm_valid, gn_valid, met_valid})
);

bind jcs_acq_peak jcs_acq_pipe_chk #(
  .STAGES (11)
) u_pipe_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .stage_valid ({s1_valid, s2_valid, ck_valid, hf_valid, s3_valid, s4_valid, s5_valid,
                 s6_valid, s7_valid, ev_valid, 1'b0})
);
