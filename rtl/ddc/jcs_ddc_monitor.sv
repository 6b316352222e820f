// =============================================================================
// jcs_ddc_monitor.sv : ADC strobe cadence and branch loss monitor
// =============================================================================
module jcs_ddc_monitor
  import jcs_pkg::*;
#(
    parameter int CADENCE = 6
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       restart,
    input  logic       enable,
    input  logic [7:0] loss_strobes,
    input  logic       strobe,
    output logic       accept,
    output logic       active,
    output logic       lost,
    output logic       lost_pulse
);

  localparam int COUNT_W = $clog2(CADENCE + 1);
  localparam int MISS_W = 8;

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(CADENCE);
  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);

  logic [COUNT_W-1:0] since;
  logic               primed;
  logic [COUNT_W-1:0] slot;
  logic [ MISS_W-1:0] misses;
  logic [ MISS_W-1:0] limit;
  logic               armed;
  logic               on_cadence;
  logic               missed;
  logic               declare;

  // ---------------------------------------------------------------------------
  // Accept gate
  // ---------------------------------------------------------------------------
  // A strobe closer than CADENCE cycles to the last accepted one is dropped,
  // because the time-shared filters assume at least CADENCE cycles per sample.
  // A slot without a strobe takes a fill, which repeats the last sample, so
  // the data path counts exactly the slots of the other branch and a branch
  // whose strobes return is on the same timeline.
  assign accept = (strobe || primed) && (since == FULL);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      since  <= FULL;
      primed <= 1'b0;
    end else if (accept) begin
      since  <= ONE;
      primed <= 1'b1;
    end else if (since != FULL) begin
      since <= since + ONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Cadence and missed strobes
  // ---------------------------------------------------------------------------
  assign on_cadence = armed && strobe && (slot == FULL);
  assign missed     = armed && !strobe && (slot == FULL);
  assign limit      = (loss_strobes == '0) ? MISS_W'(1) : loss_strobes;
  assign declare    = missed && !lost && (misses + MISS_W'(1) >= limit);

  always_ff @(posedge clk) begin
    if (!rst_n || restart || !enable) begin
      armed  <= 1'b0;
      slot   <= ONE;
      misses <= '0;
      active <= 1'b0;
    end else begin
      if (strobe) begin
        armed <= 1'b1;
      end

      if (strobe || slot == FULL) begin
        slot <= ONE;
      end else begin
        slot <= slot + ONE;
      end

      if (strobe) begin
        misses <= '0;
      end else if (missed && misses != '1) begin
        misses <= misses + MISS_W'(1);
      end

      if (on_cadence) begin
        active <= 1'b1;
      end else if (missed || strobe) begin
        active <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loss
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart || !enable) begin
      lost       <= 1'b0;
      lost_pulse <= 1'b0;
    end else begin
      lost_pulse <= declare;
      if (declare) begin
        lost <= 1'b1;
      end
    end
  end

endmodule
