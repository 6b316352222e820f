// =============================================================================
// jcs_top_pass_chk.sv : pass hand-over event against jcs_eq acceptance
// =============================================================================
module jcs_top_pass_chk (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic pass_event,
    input logic pass_accept
);

  // jcs_csr takes a window out of flight with stat.ev_pass, so the event must
  // come exactly when jcs_eq accepts a pass
  a_pass_event :
  assert property (@(posedge clk) disable iff (!rst_n) (pass_event && !restart) == pass_accept)
  else $error("top: stat.ev_pass differs from the pass acceptance of jcs_eq");

endmodule

bind jcs_ofdm jcs_top_pass_chk u_pass_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (cfg_bus.restart),
    .pass_event (stat_bus.ev_pass),
    .pass_accept(u_eq.accept)
);
