// =============================================================================
// jcs_ddc_fir.sv : symmetric FIR decimating by two, one MAC per lane
// =============================================================================
module jcs_ddc_fir #(
    parameter int                       TAPS                  = 17,
    parameter int                       DATA_W                = 16,
    parameter int                       COEF_W                = 18,
    parameter int                       COEF_FRAC             = 18,
    parameter int                       ACC_W                 = 40,
    parameter logic signed [COEF_W-1:0] COEF     [(TAPS+1)/2] = '{default: '0}
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     restart,
    input  logic                     in_valid,
    input  logic signed [DATA_W-1:0] in_i,
    input  logic signed [DATA_W-1:0] in_q,
    output logic                     out_valid,
    output logic signed [DATA_W-1:0] out_i,
    output logic signed [DATA_W-1:0] out_q
);

  localparam int HALF = (TAPS + 1) / 2;
  localparam int DEPTH = TAPS + 2;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int TAP_W = $clog2(HALF);
  localparam int FILL_W = $clog2(TAPS);
  localparam int SUM_W = DATA_W + 1;
  localparam int PROD_W = SUM_W + COEF_W;

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [TAP_W-1:0] LAST_TAP = TAP_W'(HALF - 1);
  localparam logic [FILL_W-1:0] FILLED = FILL_W'(TAPS - 1);
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [ACC_W-COEF_FRAC-1:0] OUT_MAX = (ACC_W - COEF_FRAC)'(2 ** (DATA_W - 1) - 1);
  localparam logic signed [ACC_W-COEF_FRAC-1:0] OUT_MIN = -(ACC_W - COEF_FRAC)'(2 ** (DATA_W - 1));

  logic signed [DATA_W-1:0] line_i      [DEPTH];
  logic signed [DATA_W-1:0] line_q      [DEPTH];
  logic        [ PTR_W-1:0] write_ptr;
  logic        [ PTR_W-1:0] write_next;
  logic                     odd;
  logic        [FILL_W-1:0] fill;
  logic                     trigger;

  logic                     busy;
  logic        [ TAP_W-1:0] tap;
  logic        [ PTR_W-1:0] newer;
  logic        [ PTR_W-1:0] older;
  logic        [ PTR_W-1:0] older_start;

  // Pipeline flags: read, pre-add, multiply, accumulate
  logic        [       3:0] stage_valid;
  logic        [       2:0] stage_first;
  logic        [       3:0] stage_last;

  logic signed [DATA_W-1:0] newer_i;
  logic signed [DATA_W-1:0] newer_q;
  logic signed [DATA_W-1:0] older_i;
  logic signed [DATA_W-1:0] older_q;
  logic signed [COEF_W-1:0] coef_1;
  logic signed [COEF_W-1:0] coef_2;
  logic signed [ SUM_W-1:0] sum_i;
  logic signed [ SUM_W-1:0] sum_q;
  logic signed [PROD_W-1:0] product_i;
  logic signed [PROD_W-1:0] product_q;
  logic signed [ ACC_W-1:0] acc_i;
  logic signed [ ACC_W-1:0] acc_q;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  assign write_next = (write_ptr == LAST_PTR) ? '0 : write_ptr + PTR_W'(1);
  assign trigger    = in_valid && odd && (fill == FILLED);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      write_ptr <= '0;
      odd       <= 1'b0;
      fill      <= '0;
    end else if (in_valid) begin
      write_ptr <= write_next;
      odd       <= !odd;
      if (fill != FILLED) begin
        fill <= fill + FILL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_i[write_next] <= in_i;
      line_q[write_next] <= in_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap sequencer
  // ---------------------------------------------------------------------------
  // The oldest sample of the window sits three slots past the newest, because
  // the line holds TAPS + 2 samples so that two more can arrive mid-sequence.
  assign older_start = (write_next >= PTR_W'(DEPTH - 3)) ? write_next - PTR_W'(DEPTH - 3)
                                                         : write_next + PTR_W'(3);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      busy <= 1'b0;
      tap  <= '0;
    end else if (trigger) begin
      busy <= 1'b1;
      tap  <= '0;
    end else if (busy) begin
      busy <= (tap != LAST_TAP);
      tap  <= tap + TAP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (trigger) begin
      newer <= write_next;
      older <= older_start;
    end else if (busy) begin
      newer <= (newer == '0) ? LAST_PTR : newer - PTR_W'(1);
      older <= (older == LAST_PTR) ? '0 : older + PTR_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Read, pre-add, multiply, accumulate
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage_valid <= '0;
      stage_first <= '0;
      stage_last  <= '0;
    end else begin
      stage_valid <= {stage_valid[2:0], busy};
      stage_first <= {stage_first[1:0], busy && tap == '0};
      stage_last  <= {stage_last[2:0], busy && tap == LAST_TAP};
    end
  end

  always_ff @(posedge clk) begin
    newer_i <= line_i[newer];
    newer_q <= line_q[newer];
    older_i <= line_i[older];
    older_q <= line_q[older];
    coef_1 <= COEF[tap];

    // The center tap has no partner
    sum_i <= SUM_W'(newer_i) + (stage_last[0] ? '0 : SUM_W'(older_i));
    sum_q <= SUM_W'(newer_q) + (stage_last[0] ? '0 : SUM_W'(older_q));
    coef_2 <= coef_1;

    product_i <= sum_i * coef_2;
    product_q <= sum_q * coef_2;

    if (stage_valid[2]) begin
      acc_i <= ACC_W'(product_i) + (stage_first[2] ? ROUND : acc_i);
      acc_q <= ACC_W'(product_q) + (stage_first[2] ? ROUND : acc_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation and output
  // ---------------------------------------------------------------------------
  function automatic logic signed [DATA_W-1:0] saturate(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-COEF_FRAC-1:0] scaled;
    scaled = (ACC_W - COEF_FRAC)'(value >>> COEF_FRAC);
    if (scaled > OUT_MAX) begin
      return DATA_W'(OUT_MAX);
    end else if (scaled < OUT_MIN) begin
      return DATA_W'(OUT_MIN);
    end
    return DATA_W'(scaled);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[3] && stage_last[3];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3] && stage_last[3]) begin
      out_i <= saturate(acc_i);
      out_q <= saturate(acc_q);
    end
  end

endmodule
