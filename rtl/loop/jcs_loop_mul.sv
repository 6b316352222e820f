// =============================================================================
// jcs_loop_mul.sv : pipelined gain multiply with rounding shift
// =============================================================================
module jcs_loop_mul
  import jcs_pkg::*;
#(
    parameter int OPERAND_W  = 32,
    parameter int SHIFT_BITS = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                         start,
    input logic signed [ OPERAND_W-1:0] operand,
    input logic        [    GAIN_W-1:0] gain,
    input logic        [SHIFT_BITS-1:0] shift,    // 8 .. 31

    output logic                        done,
    output logic signed [OPERAND_W-1:0] result
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int HALF_W = OPERAND_W / 2;
  localparam int GAIN_HALF_W = GAIN_W / 2;
  localparam int PART_W = HALF_W + GAIN_HALF_W + 1;
  localparam int PAIR_W = HALF_W + GAIN_W + 1;
  localparam int FULL_W = OPERAND_W + GAIN_W + 1;
  localparam int MIN_SHIFT = 8;
  localparam int PRE_W = FULL_W - MIN_SHIFT + 1;
  localparam int STAGES = 7;
  localparam int SHIFT_STAGE = 4;

  logic [STAGES-1:0] stage_valid;
  logic [SHIFT_BITS-1:0] shift_q[SHIFT_STAGE];

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  logic signed [OPERAND_W-1:0] operand_q;
  logic [GAIN_W-1:0] gain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_q <= '0;
      gain_q    <= '0;
    end else if (start) begin
      operand_q <= operand;
      gain_q    <= gain;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: four quarter products, 16 by 8 bits each
  // ---------------------------------------------------------------------------
  logic signed [HALF_W:0] operand_hi;
  logic signed [HALF_W:0] operand_lo;
  logic signed [GAIN_HALF_W:0] gain_hi;
  logic signed [GAIN_HALF_W:0] gain_lo;
  logic signed [PART_W-1:0] part_hh;
  logic signed [PART_W-1:0] part_hl;
  logic signed [PART_W-1:0] part_lh;
  logic signed [PART_W-1:0] part_ll;

  assign operand_hi = $signed({operand_q[OPERAND_W-1], operand_q[OPERAND_W-1:HALF_W]});
  assign operand_lo = $signed({1'b0, operand_q[HALF_W-1:0]});
  assign gain_hi    = $signed({1'b0, gain_q[GAIN_W-1:GAIN_HALF_W]});
  assign gain_lo    = $signed({1'b0, gain_q[GAIN_HALF_W-1:0]});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_hh <= '0;
      part_hl <= '0;
      part_lh <= '0;
      part_ll <= '0;
    end else if (stage_valid[0]) begin
      part_hh <= PART_W'(operand_hi * gain_hi);
      part_hl <= PART_W'(operand_hi * gain_lo);
      part_lh <= PART_W'(operand_lo * gain_hi);
      part_ll <= PART_W'(operand_lo * gain_lo);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: one product per operand half
  // ---------------------------------------------------------------------------
  logic signed [PAIR_W-1:0] pair_hi;
  logic signed [PAIR_W-1:0] pair_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_hi <= '0;
      pair_lo <= '0;
    end else if (stage_valid[1]) begin
      pair_hi <= (PAIR_W'(part_hh) <<< GAIN_HALF_W) + PAIR_W'(part_hl);
      pair_lo <= (PAIR_W'(part_lh) <<< GAIN_HALF_W) + PAIR_W'(part_ll);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: full product, low half passed through
  // ---------------------------------------------------------------------------
  logic signed [FULL_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product <= '0;
    end else if (stage_valid[2]) begin
      product[HALF_W-1:0] <= pair_lo[HALF_W-1:0];
      product[FULL_W-1:HALF_W] <= (FULL_W - HALF_W)'(pair_hi + (pair_lo >>> HALF_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: shift by all but the rounding bit
  // ---------------------------------------------------------------------------
  logic signed [PRE_W-1:0] shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shifted <= '0;
    end else if (stage_valid[3]) begin
      shifted <= PRE_W'(product >>> (shift_q[SHIFT_STAGE-1] - 1'b1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: round half up
  // ---------------------------------------------------------------------------
  logic signed [PRE_W-1:0] rounded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounded <= '0;
    end else if (stage_valid[4]) begin
      rounded <= (shifted + PRE_W'(1)) >>> 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [PRE_W-1:0] MAX_VALUE = PRE_W'({1'b0, {(OPERAND_W - 1) {1'b1}}});
  localparam logic signed [PRE_W-1:0] MIN_VALUE = -MAX_VALUE - PRE_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result <= '0;
    end else if (stage_valid[5]) begin
      if (rounded > MAX_VALUE) begin
        result <= MAX_VALUE[OPERAND_W-1:0];
      end else if (rounded < MIN_VALUE) begin
        result <= MIN_VALUE[OPERAND_W-1:0];
      end else begin
        result <= rounded[OPERAND_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and shift pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      for (int k = 0; k < SHIFT_STAGE; k++) begin
        shift_q[k] <= SHIFT_BITS'(MIN_SHIFT);
      end
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], start};
      if (start) begin
        shift_q[0] <= shift;
      end
      for (int k = 1; k < SHIFT_STAGE; k++) begin
        shift_q[k] <= shift_q[k-1];
      end
    end
  end

  assign done = stage_valid[STAGES-1];

endmodule
