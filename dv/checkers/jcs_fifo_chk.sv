// =============================================================================
// jcs_fifo_chk.sv : overflow and underflow checks for jcs_fifo
// =============================================================================
module jcs_fifo_chk (
  input logic clk,
  input logic rst_n,
  input logic push,
  input logic pop,
  input logic full,
  input logic empty
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
    else $error("jcs_fifo: push while full");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("jcs_fifo: pop while empty");

endmodule

bind jcs_fifo jcs_fifo_chk u_fifo_chk (
  .clk   (clk),
  .rst_n (rst_n),
  .push  (push),
  .pop   (pop),
  .full  (full),
  .empty (empty)
);
