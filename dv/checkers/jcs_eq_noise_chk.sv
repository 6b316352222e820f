// =============================================================================
// jcs_eq_noise_chk.sv : pilot term schedule checks for jcs_eq_noise
// =============================================================================
module jcs_eq_noise_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic aligned_valid,
    input logic work_valid,
    input logic work_next,
    input logic held_valid,
    input logic operand_load,
    input logic busy
);

  // ---------------------------------------------------------------------------
  // Pilot schedule
  // ---------------------------------------------------------------------------
  a_held_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      aligned_valid && held_valid |-> work_next)
  else $error("jcs_eq_noise: pilot arrived with one held and the multipliers busy");

  a_held_behind_work :
  assert property (@(posedge clk) disable iff (!rst_n || flush) held_valid |-> work_valid)
  else $error("jcs_eq_noise: pilot held with no pilot in work");

  a_operands_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      operand_load |-> !(aligned_valid || work_valid || held_valid))
  else $error("jcs_eq_noise: weight update operands loaded while pilot terms are formed");

  a_busy_covers_terms :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      aligned_valid || work_valid |-> busy)
  else $error("jcs_eq_noise: pilot terms pending while not busy");

endmodule

bind jcs_eq_noise jcs_eq_noise_chk u_noise_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .aligned_valid(s1_valid),
    .work_valid   (work_valid),
    .work_next    (work_next),
    .held_valid   (held_valid),
    .operand_load (operand_load),
    .busy         (busy)
);
