// =============================================================================
// jcs_ddc_farrow.sv : cubic Farrow resampler from 2 Fs to Fs
// =============================================================================
module jcs_ddc_farrow
  import jcs_pkg::*;
#(
    parameter int DATA_W = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     restart,
    input  logic                     rate_load,
    input  logic signed [RATE_W-1:0] rate,
    input  logic                     step_load,
    input  logic signed [STEP_W-1:0] step,
    input  logic                     in_valid,
    input  logic signed [DATA_W-1:0] in_i,
    input  logic signed [DATA_W-1:0] in_q,
    output logic                     out_valid,
    output logic signed [DATA_W-1:0] out_i,
    output logic signed [DATA_W-1:0] out_q
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // The position counts 2 Fs input samples with POS_FRAC fractional bits, so
  // one rate LSB (2^-32 of the nominal step of two samples) is exactly one LSB.
  localparam int POS_FRAC = 31;
  localparam int DELTA_W = POS_FRAC + 2;
  localparam int MU_W = 16;
  localparam int PEND_W = STEP_W + 2;
  localparam int SLICE_MAX = 1024;
  localparam int STEP_SHIFT = POS_FRAC - FRAC_BITS + 1;
  localparam int WAIT_W = 3;
  localparam int COEF_W = 18;
  localparam int PART_W = DATA_W + 4;
  localparam int PROD_W = COEF_W + MU_W + 1;
  localparam int HORNER_W = PROD_W + 1;

  localparam logic signed [PEND_W-1:0] PEND_MAX = PEND_W'(SLICE_MAX);
  localparam logic signed [PEND_W-1:0] PEND_MIN = -PEND_W'(SLICE_MAX);
  localparam logic signed [PEND_W:0] PEND_LIMIT = (PEND_W + 1)'(3 * 4096);
  localparam logic [WAIT_W-1:0] WAIT_START = WAIT_W'(4);
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'(2 ** (COEF_W - 1) - 1);
  localparam logic signed [COEF_W-1:0] COEF_MIN = -COEF_W'(2 ** (COEF_W - 1));
  localparam logic signed [DATA_W-1:0] OUT_MAX = DATA_W'(2 ** (DATA_W - 1) - 1);
  localparam logic signed [DATA_W-1:0] OUT_MIN = -DATA_W'(2 ** (DATA_W - 1));

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PART_W-1:0] part_t;

  // ---------------------------------------------------------------------------
  // Rate and pending phase step
  // ---------------------------------------------------------------------------
  logic signed [RATE_W-1:0] rate_active;
  logic signed [PEND_W-1:0] pending;
  logic signed [PEND_W-1:0] slice;
  logic signed [  PEND_W:0] slice_taken;
  logic signed [  PEND_W:0] step_added;
  logic signed [  PEND_W:0] pending_sum;
  logic                     trigger;

  assign slice = (pending > PEND_MAX) ? PEND_MAX : (pending < PEND_MIN) ? PEND_MIN : pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_active <= '0;
    end else if (rate_load) begin
      rate_active <= rate;
    end
  end

  // A step larger than a quarter Fs sample is spread over several outputs,
  // so the base index never advances by less than one or more than three.
  // The sum saturates because a branch without strobes takes no slices while
  // the boundaries keep adding steps.
  assign slice_taken = trigger ? (PEND_W + 1)'(slice) : '0;
  assign step_added  = step_load ? (PEND_W + 1)'(step) : '0;
  assign pending_sum = (PEND_W + 1)'(pending) - slice_taken + step_added;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pending <= '0;
    end else if (pending_sum > PEND_LIMIT) begin
      pending <= PEND_W'(PEND_LIMIT);
    end else if (pending_sum < -PEND_LIMIT) begin
      pending <= PEND_W'(-PEND_LIMIT);
    end else begin
      pending <= PEND_W'(pending_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------
  logic        [  WAIT_W-1:0] wait_count;
  logic        [POS_FRAC-1:0] fraction;
  logic        [    MU_W-1:0] mu;
  logic        [         2:0] update;
  logic signed [  PEND_W-1:0] slice_held;
  logic signed [  RATE_W-1:0] rate_held;
  logic signed [ DELTA_W-1:0] delta;
  logic signed [ DELTA_W-1:0] position;

  assign trigger  = in_valid && (wait_count == WAIT_W'(1));
  assign position = DELTA_W'(fraction) + delta;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      update     <= '0;
      wait_count <= WAIT_START;
      fraction   <= '0;
    end else begin
      update <= {update[1:0], trigger};

      if (update[1]) begin
        fraction   <= position[POS_FRAC-1:0];
        wait_count <= WAIT_W'(2) + WAIT_W'(signed'(position[DELTA_W-1:POS_FRAC]));
      end else if (in_valid) begin
        wait_count <= wait_count - WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trigger) begin
      mu         <= fraction[POS_FRAC-1-:MU_W];
      slice_held <= slice;
      rate_held  <= rate_active;
    end
    if (update[0]) begin
      delta <= DELTA_W'(rate_held) + (DELTA_W'(slice_held) <<< STEP_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Input history and polynomial coefficients
  // ---------------------------------------------------------------------------
  data_t history_i[4];
  data_t history_q[4];
  part_t diff_i;
  part_t diff_q;
  part_t outer_i;
  part_t outer_q;
  part_t plus_i;
  part_t plus_q;
  part_t minus_i;
  part_t minus_q;
  coef_t slope_i;
  coef_t slope_q;
  data_t center_i;
  data_t center_q;
  coef_t c1_i;
  coef_t c1_q;
  coef_t c2_i;
  coef_t c2_q;
  coef_t c3_i;
  coef_t c3_q;
  data_t x0_i;
  data_t x0_q;

  function automatic coef_t clip(part_t value);
    if (value > PART_W'(COEF_MAX)) begin
      return COEF_MAX;
    end else if (value < PART_W'(COEF_MIN)) begin
      return COEF_MIN;
    end
    return COEF_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (in_valid) begin
      history_i <= '{history_i[1], history_i[2], history_i[3], in_i};
      history_q <= '{history_q[1], history_q[2], history_q[3], in_q};
    end
  end

  // Catmull-Rom terms, twice their value: c1 = x1 - xm1,
  // c2 = 2 xm1 - 5 x0 + 4 x1 - x2, c3 = 3 (x0 - x1) + x2 - xm1
  always_ff @(posedge clk) begin
    if (update[0]) begin
      diff_i   <= PART_W'(history_i[1]) - PART_W'(history_i[2]);
      diff_q   <= PART_W'(history_q[1]) - PART_W'(history_q[2]);
      outer_i  <= PART_W'(history_i[3]) - PART_W'(history_i[0]);
      outer_q  <= PART_W'(history_q[3]) - PART_W'(history_q[0]);
      plus_i   <= (PART_W'(history_i[0]) <<< 1) + (PART_W'(history_i[2]) <<< 2);
      plus_q   <= (PART_W'(history_q[0]) <<< 1) + (PART_W'(history_q[2]) <<< 2);
      minus_i  <= (PART_W'(history_i[1]) <<< 2) + PART_W'(history_i[1]) + PART_W'(history_i[3]);
      minus_q  <= (PART_W'(history_q[1]) <<< 2) + PART_W'(history_q[1]) + PART_W'(history_q[3]);
      slope_i  <= COEF_W'(history_i[2]) - COEF_W'(history_i[0]);
      slope_q  <= COEF_W'(history_q[2]) - COEF_W'(history_q[0]);
      center_i <= history_i[1];
      center_q <= history_q[1];
    end
    if (update[1]) begin
      c3_i <= clip((diff_i <<< 1) + diff_i + outer_i);
      c3_q <= clip((diff_q <<< 1) + diff_q + outer_q);
      c2_i <= clip(plus_i - minus_i);
      c2_q <= clip(plus_q - minus_q);
      c1_i <= slope_i;
      c1_q <= slope_q;
      x0_i <= center_i;
      x0_q <= center_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Horner evaluation, I and Q interleaved on one multiplier
  // ---------------------------------------------------------------------------
  // Step n multiplies in cycle n and adds in cycle n + 1, so the I and Q
  // chains alternate and each product is ready one cycle after it starts.
  logic        [         6:0] horner;
  coef_t                      operand;
  coef_t                      partial_i;
  coef_t                      partial_q;
  logic signed [  PROD_W-1:0] product;
  logic signed [HORNER_W-1:0] sum;
  logic signed [HORNER_W-1:0] addend;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      horner <= '0;
    end else begin
      horner <= {horner[5:0], update[2]};
    end
  end

  always_comb begin
    case (1'b1)
      horner[0]: operand = c3_i;
      horner[1]: operand = c3_q;
      horner[2]: operand = partial_i;
      horner[3]: operand = partial_q;
      horner[4]: operand = partial_i;
      default:   operand = partial_q;
    endcase
  end

  // Rounding constants sit below the aligned term
  always_comb begin
    case (1'b1)
      horner[1]: addend = HORNER_W'(signed'({c2_i, 16'h8000}));
      horner[2]: addend = HORNER_W'(signed'({c2_q, 16'h8000}));
      horner[3]: addend = HORNER_W'(signed'({c1_i, 16'h8000}));
      horner[4]: addend = HORNER_W'(signed'({c1_q, 16'h8000}));
      horner[5]: addend = HORNER_W'(signed'({x0_i, 17'h10000}));
      default:   addend = HORNER_W'(signed'({x0_q, 17'h10000}));
    endcase
  end

  assign sum = addend + HORNER_W'(product);

  always_ff @(posedge clk) begin
    product <= operand * signed'({1'b0, mu});
  end

  always_ff @(posedge clk) begin
    if (horner[1] || horner[3]) begin
      partial_i <= clip(PART_W'(sum >>> MU_W));
    end
    if (horner[2] || horner[4]) begin
      partial_q <= clip(PART_W'(sum >>> MU_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  function automatic data_t saturate(logic signed [HORNER_W-1:0] value);
    logic signed [HORNER_W-1:0] scaled;
    scaled = value >>> (MU_W + 1);
    if (scaled > HORNER_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (scaled < HORNER_W'(OUT_MIN)) begin
      return OUT_MIN;
    end
    return DATA_W'(scaled);
  endfunction

  data_t held_i;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= horner[6];
    end
  end

  always_ff @(posedge clk) begin
    if (horner[5]) begin
      held_i <= saturate(sum);
    end
    if (horner[6]) begin
      out_i <= held_i;
      out_q <= saturate(sum);
    end
  end

endmodule
