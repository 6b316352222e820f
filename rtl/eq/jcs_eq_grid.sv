// =============================================================================
// jcs_eq_grid.sv : grid channel of the primary branch to jcs_fft
// =============================================================================
module jcs_eq_grid
  import jcs_pkg::*;
#(
    localparam int STORE_W = 38,
    localparam int HEXP_W  = 6,
    localparam int HM_W    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Transfer request
    input  logic                start,
    input  logic [BRANCH_W-1:0] start_branch,
    input  logic [  GRID_W-1:0] start_last_grid,
    input  logic [   EXP_W-1:0] start_exponent,
    input  logic [         1:0] start_span,
    input  logic [         2:0] start_period,
    input  logic [         1:0] start_newest,
    input  logic [         1:0] start_previous,
    output logic                busy,

    // Pilot store read port
    output logic                store_rd,
    output logic [BRANCH_W-1:0] store_branch,
    output logic [  GRID_W-1:0] store_addr,
    input  logic                store_ack,
    input  logic [ STORE_W-1:0] store_data,

    // Grid stream
    jcs_cplx_if.src grid
);

  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int INDEX_W = GRID_W + 1;

  typedef struct packed {
    logic [HEXP_W-1:0]      exponent;
    logic signed [HM_W-1:0] i;
    logic signed [HM_W-1:0] q;
  } grid_value_t;

  typedef struct packed {
    logic [GRID_W-1:0]       index;
    logic signed [FFT_W-1:0] i;
    logic signed [FFT_W-1:0] q;
  } beat_t;

  // Mantissa * 2^distance, saturated to FFT_W
  function automatic logic signed [FFT_W-1:0] to_word(logic signed [HM_W-1:0] mantissa,
                                                      logic signed [HEXP_W:0] distance);
    logic signed [FFT_W+HM_W-1:0] wide;
    if (distance <= -(HEXP_W + 1)'(HM_W)) begin
      return FFT_W'(mantissa >>> (HM_W - 1));
    end
    if (distance < 0) begin
      return FFT_W'(mantissa >>> (-distance));
    end
    if (mantissa == '0) begin
      return '0;
    end
    if (distance >= (HEXP_W + 1)'(FFT_W)) begin
      return mantissa[HM_W-1] ? FFT_W'(-(2 ** (FFT_W - 1))) : FFT_W'(2 ** (FFT_W - 1) - 1);
    end
    wide = (FFT_W + HM_W)'(mantissa) <<< distance;
    if (wide > (FFT_W + HM_W)'(2 ** (FFT_W - 1) - 1)) begin
      return FFT_W'(2 ** (FFT_W - 1) - 1);
    end
    if (wide < -(FFT_W + HM_W)'(2 ** (FFT_W - 1))) begin
      return FFT_W'(-(2 ** (FFT_W - 1)));
    end
    return FFT_W'(wide);
  endfunction

  logic                      active;
  logic        [INDEX_W-1:0] index;
  logic        [ GRID_W-1:0] last_grid;
  logic        [  EXP_W-1:0] exponent;
  logic                      real_entry;
  logic                      in_span;
  logic        [        1:0] span;
  logic        [        2:0] period;
  logic        [        1:0] newest;
  logic        [        1:0] previous;
  logic        [        1:0] residue;
  logic                      can_issue;
  logic                      issued;
  logic                      read_q;
  logic                      zero_q;
  logic        [ GRID_W-1:0] index_q;
  logic                      fetch_valid;
  logic                      fetch_zero;
  logic        [ GRID_W-1:0] fetch_index;
  grid_value_t               fetch_value;
  beat_t                     push_beat;
  logic                      fifo_full;
  logic                      fifo_empty;
  logic                      fifo_pop;
  beat_t                     fifo_head;
  logic        [COUNT_W-1:0] fifo_count;
  logic        [COUNT_W-1:0] in_flight;
  logic signed [   HEXP_W:0] distance;
  logic                      grid_valid_q;

  // ---------------------------------------------------------------------------
  // Read sequence, 2048 entries, zero beyond the grid
  // ---------------------------------------------------------------------------
  assign in_flight = COUNT_W'(read_q) + COUNT_W'(fetch_valid);
  assign can_issue = active && ((fifo_count + in_flight) < COUNT_W'(FIFO_DEPTH));
  // With a span of k symbols only the residues of the newest k passes are read
  assign in_span    = (span == 2'd0) || ({1'b0, span} >= period) || (residue == newest)
                   || ((span == 2'd2) && (residue == previous));
  assign real_entry = (GRID_W'(index) <= last_grid) && in_span;
  assign store_rd = can_issue && real_entry;
  assign store_addr = GRID_W'(index);
  assign issued = real_entry ? store_ack : can_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
    end else if (start && !active) begin
      active <= 1'b1;
    end else if (issued && index == INDEX_W'(GRID_N - 1)) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start && !active) begin
      index        <= '0;
      residue      <= '0;
      store_branch <= start_branch;
      last_grid    <= start_last_grid;
      exponent     <= start_exponent;
      span         <= start_span;
      period       <= start_period;
      newest       <= start_newest;
      previous     <= start_previous;
    end else if (issued) begin
      index   <= index + 1'b1;
      residue <= ({1'b0, residue} == period - 1'b1) ? '0 : residue + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_q      <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      read_q      <= issued;
      fetch_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    zero_q      <= !real_entry;
    index_q     <= GRID_W'(index);
    fetch_zero  <= zero_q;
    fetch_index <= index_q;
    fetch_value <= store_data;
  end

  // ---------------------------------------------------------------------------
  // Common exponent, the primary branch's block exponent of the pass
  // ---------------------------------------------------------------------------
  assign distance        = (HEXP_W + 1)'(fetch_value.exponent) - (HEXP_W + 1)'(exponent);
  assign push_beat.index = fetch_index;
  assign push_beat.i     = fetch_zero ? '0 : to_word(fetch_value.i, distance);
  assign push_beat.q     = fetch_zero ? '0 : to_word(fetch_value.q, distance);

  jcs_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (fetch_valid),
      .push_data(push_beat),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Stream register
  // ---------------------------------------------------------------------------

  assign fifo_pop = (!grid_valid_q || grid.ready) && !fifo_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      grid_valid_q <= 1'b0;
    end else if (!grid_valid_q || grid.ready) begin
      grid_valid_q <= !fifo_empty;
    end
  end

  // Valid is also masked in the first reset cycle, before the register clears
  assign grid.valid = grid_valid_q && rst_n;

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      grid.index    <= BIN_W'(fifo_head.index);
      grid.last     <= (fifo_head.index == GRID_W'(GRID_N - 1));
      grid.i        <= fifo_head.i;
      grid.q        <= fifo_head.q;
      grid.exponent <= exponent;
    end
  end

  assign busy = active || read_q || fetch_valid || !fifo_empty || grid_valid_q;

endmodule
