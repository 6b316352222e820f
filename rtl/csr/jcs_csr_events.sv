// =============================================================================
// jcs_csr_events.sv : event counters and interrupt status
// =============================================================================
module jcs_csr_events
  import jcs_pkg::*;
#(
    localparam int COUNTERS = 8,
    localparam int COUNT_W  = 32,
    localparam int IRQ_W    = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           jcs_stat_if.csr                             stat,
    input  logic                                       restart,
    input  logic                                       land,
    input  logic                                       refuse,
    input  logic           [   IRQ_W-1:0]              raw_clear,
    input  logic                                       enable_write,
    input  logic           [   IRQ_W-1:0]              enable_wdata,
    output logic           [COUNTERS-1:0][COUNT_W-1:0] counters,
    output logic           [   IRQ_W-1:0]              irq_raw,
    output logic           [   IRQ_W-1:0]              irq_enable,
    output logic                                       irq
);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int C_WINDOWS = 0;
  localparam int C_SYMBOLS = 1;
  localparam int C_DROP_UNLOCKED = 2;
  localparam int C_DROP_BUSY = 3;
  localparam int C_DROP_FLUSH = 4;
  localparam int C_LOCK_LOSSES = 5;
  localparam int C_COMMITS = 6;
  localparam int C_REFUSED = 7;

  localparam int FLIGHT_W = 4;
  localparam int AMOUNT_W = FLIGHT_W + 1;

  // ---------------------------------------------------------------------------
  // Windows in flight
  // ---------------------------------------------------------------------------
  // Windows counted and not yet accepted by jcs_eq are lost at a soft restart.
  // They are taken in the cycle after the pulse, because stat.ev_window lags
  // sync.boundary by one cycle. The count holds at both ends so that the pass
  // of a window that was never counted cannot wrap it.
  logic                restart_late;
  logic                handed;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] flight_next;
  logic [FLIGHT_W-1:0] flushed_windows;

  assign handed = stat.ev_pass && !restart;

  always_comb begin
    flight_next = in_flight;
    if (stat.ev_window && !handed && (in_flight != '1)) begin
      flight_next = in_flight + 1'b1;
    end else if (!stat.ev_window && handed && (in_flight != '0)) begin
      flight_next = in_flight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_late    <= 1'b0;
      in_flight       <= '0;
      flushed_windows <= '0;
    end else begin
      restart_late <= restart;
      if (restart_late) begin
        in_flight       <= '0;
        flushed_windows <= flight_next;
      end else begin
        in_flight       <= flight_next;
        flushed_windows <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counting
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0] count_event;
  logic [AMOUNT_W-1:0] flush_amount;

  // Flushed drops of three sources can meet in one cycle
  assign flush_amount = AMOUNT_W'(stat.ev_drop_flush) + AMOUNT_W'(stat.ev_window_cut)
                      + AMOUNT_W'(flushed_windows);

  always_comb begin
    count_event                  = '0;
    count_event[C_WINDOWS]       = stat.ev_window || stat.ev_window_cut;
    count_event[C_SYMBOLS]       = stat.ev_symbol_out;
    count_event[C_DROP_UNLOCKED] = stat.ev_drop_unlocked;
    count_event[C_DROP_BUSY]     = stat.ev_drop_busy;
    count_event[C_DROP_FLUSH]    = flush_amount != '0;
    count_event[C_LOCK_LOSSES]   = stat.ev_unlock;
    count_event[C_COMMITS]       = land;
    count_event[C_REFUSED]       = refuse;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (count_event[c]) begin
          counters[c] <= counters[c] + ((c == C_DROP_FLUSH) ? COUNT_W'(flush_amount) : COUNT_W'(1));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  localparam int I_LOCK = 0;
  localparam int I_UNLOCK = 1;
  localparam int I_PAIR_CHANGE = 2;
  localparam int I_LANDED = 3;
  localparam int I_REFUSED = 4;
  localparam int I_DROP = 5;
  localparam int I_BRANCH_LOST = 6;
  localparam int I_OVERRUN = 7;

  logic [IRQ_W-1:0] irq_set;

  logic drop_event;

  assign drop_event = stat.ev_drop_unlocked || stat.ev_drop_busy || (flush_amount != '0);

  always_comb begin
    irq_set                = '0;
    irq_set[I_LOCK]        = stat.ev_lock;
    irq_set[I_UNLOCK]      = stat.ev_unlock;
    irq_set[I_PAIR_CHANGE] = stat.ev_pair_change;
    irq_set[I_LANDED]      = land;
    irq_set[I_REFUSED]     = refuse;
    irq_set[I_DROP]        = drop_event;
    irq_set[I_BRANCH_LOST] = |stat.ev_branch_lost;
    irq_set[I_OVERRUN]     = stat.ev_overrun;
  end

  // A bit that sets in the cycle it is cleared stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_raw    <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_raw <= (irq_raw & ~raw_clear) | irq_set;
      if (enable_write) begin
        irq_enable <= enable_wdata;
      end
      irq <= |(irq_raw & irq_enable);
    end
  end

endmodule
