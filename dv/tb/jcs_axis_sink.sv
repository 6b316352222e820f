// =============================================================================
// jcs_axis_sink.sv : AXI4-Stream sink with random backpressure
// =============================================================================
module jcs_axis_sink (
    input  logic clk,
    input  logic rst_n,
    input  logic tvalid,
    input  logic tlast,
    output logic tready
);

  int unsigned ready_percent;
  int unsigned hold_left;
  longint      beats;
  longint      packets;

  initial begin
    ready_percent = 100;
    hold_left     = 0;
    beats         = 0;
    packets       = 0;
    tready        = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Control tasks
  // ---------------------------------------------------------------------------
  task automatic set_ready_percent(input int unsigned percent);
    ready_percent = percent;
  endtask

  task automatic hold_low(input int unsigned cycles);
    hold_left = cycles;
  endtask

  // ---------------------------------------------------------------------------
  // TREADY, driven on the falling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (hold_left > 0) begin
      hold_left = hold_left - 1;
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats++;
      if (tlast) packets++;
    end
  end

endmodule
