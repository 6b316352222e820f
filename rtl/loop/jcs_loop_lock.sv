// =============================================================================
// jcs_loop_lock.sv : lock detector with counts and hysteresis
// =============================================================================
module jcs_loop_lock (
    input logic clk,
    input logic rst_n,

    input logic       clear,
    input logic       update,
    input logic       good,        // inside the lock threshold
    input logic       bad,         // outside the loss threshold
    input logic [3:0] lock_count,
    input logic [3:0] loss_count,

    output logic locked
);

  logic [3:0] count;
  logic [3:0] lock_limit;
  logic [3:0] loss_limit;

  // A count of zero behaves as one
  assign lock_limit = (lock_count == 4'd0) ? 4'd1 : lock_count;
  assign loss_limit = (loss_count == 4'd0) ? 4'd1 : loss_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      locked <= 1'b0;
      count  <= '0;
    end else if (update) begin
      if (!locked) begin
        if (!good) begin
          count <= '0;
        end else if (count + 4'd1 >= lock_limit) begin
          locked <= 1'b1;
          count  <= '0;
        end else begin
          count <= count + 4'd1;
        end
      end else begin
        if (!bad) begin
          count <= '0;
        end else if (count + 4'd1 >= loss_limit) begin
          locked <= 1'b0;
          count  <= '0;
        end else begin
          count <= count + 4'd1;
        end
      end
    end
  end

endmodule
