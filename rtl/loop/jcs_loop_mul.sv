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
  localparam int HI_W = HALF_W + GAIN_W + 1;
  localparam int LO_W = HALF_W + GAIN_W;
  localparam int FULL_W = OPERAND_W + GAIN_W + 1;
  localparam int MIN_SHIFT = 8;
  localparam int PRE_W = FULL_W - MIN_SHIFT + 1;
  localparam int STAGES = 6;

  logic        [    STAGES-1:0] stage_valid;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  logic signed [ OPERAND_W-1:0] operand_q;
  logic        [    GAIN_W-1:0] gain_q;
  logic        [SHIFT_BITS-1:0] shift_q     [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_q  <= '0;
      gain_q     <= '0;
      shift_q[0] <= SHIFT_BITS'(MIN_SHIFT);
    end else if (start) begin
      operand_q  <= operand;
      gain_q     <= gain;
      shift_q[0] <= shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: two half products
  // ---------------------------------------------------------------------------
  logic signed [HI_W-1:0] product_hi;
  logic        [LO_W-1:0] product_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_hi <= '0;
      product_lo <= '0;
    end else if (stage_valid[0]) begin
      product_hi <= HI_W'($signed(operand_q[OPERAND_W-1:HALF_W]) * $signed({1'b0, gain_q}));
      product_lo <= operand_q[HALF_W-1:0] * gain_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: recombine
  // ---------------------------------------------------------------------------
  logic signed [FULL_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product <= '0;
    end else if (stage_valid[1]) begin
      product[HALF_W-1:0] <= product_lo[HALF_W-1:0];
      product[FULL_W-1:HALF_W] <= (FULL_W - HALF_W)'(product_hi + $signed(
          {1'b0, product_lo[LO_W-1:HALF_W]}
      ));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shift by all but the rounding bit
  // ---------------------------------------------------------------------------
  logic signed [PRE_W-1:0] shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shifted <= '0;
    end else if (stage_valid[2]) begin
      shifted <= PRE_W'(product >>> (shift_q[2] - 1'b1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: round half up
  // ---------------------------------------------------------------------------
  logic signed [PRE_W-1:0] rounded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounded <= '0;
    end else if (stage_valid[3]) begin
      rounded <= (shifted + PRE_W'(1)) >>> 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [PRE_W-1:0] MAX_VALUE = PRE_W'({1'b0, {(OPERAND_W - 1) {1'b1}}});
  localparam logic signed [PRE_W-1:0] MIN_VALUE = -MAX_VALUE - PRE_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result <= '0;
    end else if (stage_valid[4]) begin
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
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      for (int k = 1; k < 3; k++) begin
        shift_q[k] <= SHIFT_BITS'(MIN_SHIFT);
      end
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], start};
      for (int k = 1; k < 3; k++) begin
        shift_q[k] <= shift_q[k-1];
      end
    end
  end

  assign done = stage_valid[STAGES-1];

endmodule
