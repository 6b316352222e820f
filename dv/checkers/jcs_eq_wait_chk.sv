// =============================================================================
// jcs_eq_wait_chk.sv : lookahead FIFO order and front checks
// =============================================================================
module jcs_eq_wait_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             full,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty
);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("jcs_eq_wait: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("jcs_eq_wait: pop while empty");

  // ---------------------------------------------------------------------------
  // Front against a reference queue
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] expected    [$];
  logic             front_match;

  assign front_match = empty || ((expected.size() != 0) && (pop_data == expected[0]));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (pop && !empty && (expected.size() != 0)) begin
        void'(expected.pop_front());
      end
      if (push && !full) begin
        expected.push_back(push_data);
      end
    end
  end

  a_front :
  assert property (@(posedge clk) disable iff (!rst_n || flush) front_match)
  else $error("jcs_eq_wait: front differs from the oldest entry pushed");

endmodule

bind jcs_eq_wait jcs_eq_wait_chk #(
    .WIDTH(WIDTH)
) u_wait_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty)
);
