// =============================================================================
// jcs_csr_seq.sv : commit sequencer and pilot bank rotation
// =============================================================================
module jcs_csr_seq
  import jcs_pkg::*;
#(
    parameter  int DRAIN_CYCLES = (8192 + 2048) * 48,
    localparam int ERROR_W      = 6
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               request,
    input  logic                               restart,
    input  logic                               boundary,
    input  logic                               collecting,
    input  logic                               table_busy,
    input  logic [SPACING_W-1:0]               spacing_shadow,
    input  logic [ PSHIFT_W-1:0]               shift_shadow,
    input  logic [          2:0][CP_LEN_W-1:0] cp_len_shadow,
    input  logic [         11:0][         1:0] delay_shadow,
    input  logic [   BANK_W-1:0]               bank_active,
    output logic                               land,
    output logic                               refuse,
    output logic                               pending,
    output logic [  ERROR_W-1:0]               error,
    output logic [   BANK_W-1:0]               bank_shadow,
    output logic [   BANK_W-1:0]               bank_retiring
);

  // ---------------------------------------------------------------------------
  // Shadow checks
  // ---------------------------------------------------------------------------
  localparam int MIN_SHIFT = 3;
  localparam int MULT_W = SPACING_W + 1;

  localparam logic [CP_LEN_W-1:0] CP_CAPACITY[3] = '{CP_LEN_W'(64), CP_LEN_W'(128), CP_LEN_W'(256)};

  localparam int E_SPACING = 0;
  localparam int E_SHIFT = 1;
  localparam int E_CP_LEN = 2;
  localparam int E_DELAY = 5;

  logic [ MULT_W-1:0] spacing;
  logic [ MULT_W-1:0] shift;
  logic [ERROR_W-1:0] fault;
  logic               decide;

  assign spacing = MULT_W'(spacing_shadow);
  assign shift   = MULT_W'(shift_shadow);

  // Spacing must be P * shift with P = 1 .. 4
  always_comb begin
    fault = '0;
    fault[E_SPACING]  = !((spacing == shift) || (spacing == (shift << 1)) ||
                          (spacing == (shift << 1) + shift) || (spacing == (shift << 2)));
    fault[E_SHIFT] = (shift_shadow < PSHIFT_W'(MIN_SHIFT));
    for (int m = 0; m < 3; m++) begin
      fault[E_CP_LEN+m] = (cp_len_shadow[m] > CP_CAPACITY[m]);
    end
    for (int p = 0; p < 12; p++) begin
      fault[E_DELAY] |= (delay_shadow[p] == 2'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Drain interval
  // ---------------------------------------------------------------------------
  // A landing overwrites the retiring bank, whose last window ended at the
  // last boundary before the previous landing. That symbol can still be in
  // jcs_pilot and jcs_eq for one symbol period after its boundary. A landing
  // without a boundary therefore waits until the longest symbol period (mode
  // 3, guard 1/4) has passed since that boundary, unless a reset or soft
  // restart has flushed the data path since. The proof runs with a shorter
  // interval.
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic [DRAIN_W-1:0] drain;
  logic [DRAIN_W-1:0] drain_next;
  logic [DRAIN_W-1:0] retire_drain;

  always_comb begin
    if (boundary) begin
      drain_next = DRAIN_W'(DRAIN_CYCLES - 1);
    end else if (drain != '0) begin
      drain_next = drain - 1'b1;
    end else begin
      drain_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      drain        <= '0;
      retire_drain <= '0;
    end else begin
      drain <= drain_next;
      if (land) begin
        retire_drain <= drain_next;
      end else if (retire_drain != '0) begin
        retire_drain <= retire_drain - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Landing decision
  // ---------------------------------------------------------------------------
  // A request waits for the table engine, then takes the next boundary, or
  // lands at once while no window is being collected and the retiring bank
  // is drained.
  assign decide = pending && !table_busy && (boundary || (!collecting && (retire_drain == '0)));
  assign land   = decide && (fault == '0);
  assign refuse = decide && (fault != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      error   <= '0;
    end else begin
      pending <= request || (pending && !decide);
      if (land) begin
        error <= '0;
      end else if (refuse) begin
        error <= fault;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank rotation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_shadow   <= BANK_W'(1);
      bank_retiring <= BANK_W'(2);
    end else if (land) begin
      bank_shadow   <= bank_retiring;
      bank_retiring <= bank_active;
    end
  end

endmodule
