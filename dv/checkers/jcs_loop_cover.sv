// =============================================================================
// jcs_loop_cover.sv : LOCKED in every mode and guard
// =============================================================================
module jcs_loop_cover
  import jcs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input sync_state_e state,
    input mode_e       mode,
    input guard_e      guard
);

  logic locked;

  assign locked = (state == ST_LOCKED);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_locked_m1_g4 :
  cover property (locked && mode == MODE_1 && guard == GUARD_1_4);

  c_locked_m1_g8 :
  cover property (locked && mode == MODE_1 && guard == GUARD_1_8);

  c_locked_m1_g16 :
  cover property (locked && mode == MODE_1 && guard == GUARD_1_16);

  c_locked_m1_g32 :
  cover property (locked && mode == MODE_1 && guard == GUARD_1_32);

  c_locked_m2_g4 :
  cover property (locked && mode == MODE_2 && guard == GUARD_1_4);

  c_locked_m2_g8 :
  cover property (locked && mode == MODE_2 && guard == GUARD_1_8);

  c_locked_m2_g16 :
  cover property (locked && mode == MODE_2 && guard == GUARD_1_16);

  c_locked_m2_g32 :
  cover property (locked && mode == MODE_2 && guard == GUARD_1_32);

  c_locked_m3_g4 :
  cover property (locked && mode == MODE_3 && guard == GUARD_1_4);

  c_locked_m3_g8 :
  cover property (locked && mode == MODE_3 && guard == GUARD_1_8);

  c_locked_m3_g16 :
  cover property (locked && mode == MODE_3 && guard == GUARD_1_16);

  c_locked_m3_g32 :
  cover property (locked && mode == MODE_3 && guard == GUARD_1_32);

endmodule

bind jcs_loop jcs_loop_cover u_loop_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q),
    .mode (mode_q),
    .guard(guard_q)
);
