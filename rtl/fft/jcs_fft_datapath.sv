// =============================================================================
// jcs_fft_datapath.sv : butterfly pipeline, bank ports and read-out
// =============================================================================
module jcs_fft_datapath
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_BUF = 2 * BRANCHES + 1,
    localparam int BUF_W = $clog2(NUM_BUF)
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Operations
    input logic                op_valid,
    input logic [         1:0] op_kind,
    input logic [  ADDR_W-1:0] op_a,
    input logic [  ADDR_W-1:0] op_b,
    input logic [ ANGLE_W-1:0] op_angle,
    input logic                op_inverse,
    input logic [   BUF_W-1:0] op_rd_buf,
    input logic [   BUF_W-1:0] op_wr_buf,
    input logic [ SCALE_W-1:0] op_shift,
    input logic [BRANCH_W-1:0] op_branch,
    input logic [   CAR_W-1:0] op_index,
    input logic                op_first,
    input logic                op_last,

    input logic              ld_valid,
    input logic [ BUF_W-1:0] ld_buf,
    input logic [ADDR_W-1:0] ld_addr,
    input logic [WORD_W-1:0] ld_data,

    // Bank ports
    output logic [BANKS-1:0]             rd_en,
    output logic [BUF_W-1:0]             rd_buf,
    output logic [BANKS-1:0][ ROW_W-1:0] rd_row,
    input  logic [BANKS-1:0][WORD_W-1:0] rd_data,

    output logic [BANKS-1:0]             wr_en,
    output logic [BUF_W-1:0]             wr_buf,
    output logic [BANKS-1:0][ ROW_W-1:0] wr_row,
    output logic [BANKS-1:0][WORD_W-1:0] wr_data,

    // Stage peak
    input  logic peak_clear,
    output logic peak16,
    output logic peak15,
    output logic busy,

    // Read-out words
    output logic                       out_valid,
    output logic        [         1:0] out_kind,
    output logic        [BRANCH_W-1:0] out_branch,
    output logic        [   CAR_W-1:0] out_index,
    output logic                       out_first,
    output logic                       out_last,
    output logic signed [   FFT_W-1:0] out_i,
    output logic signed [   FFT_W-1:0] out_q
);

  localparam int SUM_W = FFT_W + 1;
  localparam int HALF_W = 9;  // twiddle split for the multipliers
  localparam int PART_W = SUM_W + HALF_W + 1;
  localparam int PROD_W = SUM_W + FFT_W;
  localparam int CPLX_W = PROD_W + 1;
  localparam int TW_FRAC = 16;  // twiddle 1.0 = 2^16
  localparam int FIRST = 2;
  localparam int LAST = 11;

  typedef struct packed {
    logic                valid;
    logic [1:0]          kind;
    logic [ADDR_W-1:0]   a;
    logic [ADDR_W-1:0]   b;
    logic [BUF_W-1:0]    wr_buf;
    logic [SCALE_W-1:0]  shift;
    logic [BRANCH_W-1:0] branch;
    logic [CAR_W-1:0]    index;
    logic                first;
    logic                last;
  } meta_t;

  meta_t meta[FIRST:LAST];

  // ---------------------------------------------------------------------------
  // Convergent rounding, x / 2^(base + shift) to the nearest, ties to even
  // ---------------------------------------------------------------------------
  function automatic logic [CPLX_W:0] round_prep(logic signed [CPLX_W-1:0] x, int base,
                                                 logic [SCALE_W-1:0] shift);
    int                       bits;
    logic signed [CPLX_W-1:0] quotient;
    logic        [CPLX_W-1:0] rest;
    logic        [CPLX_W-1:0] half;
    logic                     up;
    bits     = base + int'(shift);
    quotient = x >>> bits;
    rest     = CPLX_W'(x) & ((CPLX_W'(1) << bits) - 1'b1);
    half     = (bits == 0) ? '0 : (CPLX_W'(1) << (bits - 1));
    up       = (bits != 0) && ((rest > half) || ((rest == half) && quotient[0]));
    return {quotient, up};
  endfunction

  // ---------------------------------------------------------------------------
  // S2: bank read ports
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      meta[FIRST] <= '0;
      rd_en       <= '0;
      rd_buf      <= '0;
    end else begin
      meta[FIRST] <= '{
          valid: op_valid,
          kind: op_kind,
          a: op_a,
          b: op_b,
          wr_buf: op_wr_buf,
          shift: op_shift,
          branch: op_branch,
          index: op_index,
          first: op_first,
          last: op_last
      };
      rd_buf <= op_rd_buf;
      for (int k = 0; k < BANKS; k++) begin
        rd_en[k] <= op_valid &&
            ((bank_of(op_a) == 2'(k)) || (op_kind == OP_BFLY && bank_of(op_b) == 2'(k)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      rd_row[k] <= (bank_of(op_a) == 2'(k)) ? row_of(op_a) : row_of(op_b);
    end
  end

  // ---------------------------------------------------------------------------
  // Operation tags through the pipeline
  // ---------------------------------------------------------------------------
  for (genvar s = FIRST + 1; s <= LAST; s++) begin : g_meta
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        meta[s] <= '0;
      end else begin
        meta[s] <= meta[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle, ready at S3 and delayed to S6
  // ---------------------------------------------------------------------------
  logic signed [FFT_W-1:0] w_re[3:6];
  logic signed [FFT_W-1:0] w_im[3:6];

  jcs_fft_twiddle u_twiddle (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (op_valid),
      .angle  (op_angle),
      .inverse(op_inverse),
      .w_re   (w_re[3]),
      .w_im   (w_im[3])
  );

  always_ff @(posedge clk) begin
    for (int s = 4; s <= 6; s++) begin
      w_re[s] <= w_re[s-1];
      w_im[s] <= w_im[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // S5: operands
  // ---------------------------------------------------------------------------
  logic signed [FFT_W-1:0] a_re;
  logic signed [FFT_W-1:0] a_im;
  logic signed [FFT_W-1:0] b_re;
  logic signed [FFT_W-1:0] b_im;

  always_ff @(posedge clk) begin
    {a_im, a_re} <= rd_data[bank_of(meta[4].a)];
    {b_im, b_re} <= rd_data[bank_of(meta[4].b)];
  end

  assign out_valid  = meta[5].valid && (meta[5].kind != OP_BFLY);
  assign out_kind   = meta[5].kind;
  assign out_branch = meta[5].branch;
  assign out_index  = meta[5].index;
  assign out_first  = meta[5].first;
  assign out_last   = meta[5].last;
  assign out_i      = a_re;
  assign out_q      = a_im;

  // ---------------------------------------------------------------------------
  // S6: sum and difference
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum_re  [6:9];
  logic signed [SUM_W-1:0] sum_im  [6:9];
  logic signed [SUM_W-1:0] diff_re;
  logic signed [SUM_W-1:0] diff_im;

  always_ff @(posedge clk) begin
    sum_re[6] <= SUM_W'(a_re) + SUM_W'(b_re);
    sum_im[6] <= SUM_W'(a_im) + SUM_W'(b_im);
    diff_re   <= SUM_W'(a_re) - SUM_W'(b_re);
    diff_im   <= SUM_W'(a_im) - SUM_W'(b_im);
    for (int s = 7; s <= 9; s++) begin
      sum_re[s] <= sum_re[s-1];
      sum_im[s] <= sum_im[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // S7 to S9: difference times twiddle, each 19x18 product split in halves
  // ---------------------------------------------------------------------------
  logic signed [HALF_W-1:0] w_re_high;
  logic signed [  HALF_W:0] w_re_low;
  logic signed [HALF_W-1:0] w_im_high;
  logic signed [  HALF_W:0] w_im_low;

  assign w_re_high = w_re[6][FFT_W-1:HALF_W];
  assign w_re_low  = {1'b0, w_re[6][HALF_W-1:0]};
  assign w_im_high = w_im[6][FFT_W-1:HALF_W];
  assign w_im_low  = {1'b0, w_im[6][HALF_W-1:0]};

  // Partial products, re*re, im*im, re*im, im*re
  logic signed [PART_W-1:0] part_high[4];
  logic signed [PART_W-1:0] part_low [4];
  logic signed [PROD_W-1:0] product  [4];
  logic signed [CPLX_W-1:0] prod_re;
  logic signed [CPLX_W-1:0] prod_im;

  always_ff @(posedge clk) begin
    part_high[0] <= PART_W'(diff_re * w_re_high);
    part_low[0]  <= PART_W'(diff_re * w_re_low);
    part_high[1] <= PART_W'(diff_im * w_im_high);
    part_low[1]  <= PART_W'(diff_im * w_im_low);
    part_high[2] <= PART_W'(diff_re * w_im_high);
    part_low[2]  <= PART_W'(diff_re * w_im_low);
    part_high[3] <= PART_W'(diff_im * w_re_high);
    part_low[3]  <= PART_W'(diff_im * w_re_low);
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < 4; n++) begin
      product[n] <= (PROD_W'(part_high[n]) <<< HALF_W) + PROD_W'(part_low[n]);
    end
  end

  always_ff @(posedge clk) begin
    prod_re <= CPLX_W'(product[0]) - CPLX_W'(product[1]);
    prod_im <= CPLX_W'(product[2]) + CPLX_W'(product[3]);
  end

  // ---------------------------------------------------------------------------
  // S10 and S11: block scaling with convergent rounding
  // ---------------------------------------------------------------------------
  logic [CPLX_W:0] sum_re_prep;
  logic [CPLX_W:0] sum_im_prep;
  logic [CPLX_W:0] prod_re_prep;
  logic [CPLX_W:0] prod_im_prep;

  always_ff @(posedge clk) begin
    sum_re_prep  <= round_prep(CPLX_W'(sum_re[9]), 0, meta[9].shift);
    sum_im_prep  <= round_prep(CPLX_W'(sum_im[9]), 0, meta[9].shift);
    prod_re_prep <= round_prep(prod_re, TW_FRAC, meta[9].shift);
    prod_im_prep <= round_prep(prod_im, TW_FRAC, meta[9].shift);
  end

  // Results are kept wider than a word so the checker can see an overflow
  localparam int WIDE_W = FFT_W + 4;

  logic signed [WIDE_W-1:0] top_re_wide;
  logic signed [WIDE_W-1:0] top_im_wide;
  logic signed [WIDE_W-1:0] bot_re_wide;
  logic signed [WIDE_W-1:0] bot_im_wide;

  always_ff @(posedge clk) begin
    top_re_wide <= WIDE_W'(signed'(sum_re_prep[CPLX_W:1])) + WIDE_W'(sum_re_prep[0]);
    top_im_wide <= WIDE_W'(signed'(sum_im_prep[CPLX_W:1])) + WIDE_W'(sum_im_prep[0]);
    bot_re_wide <= WIDE_W'(signed'(prod_re_prep[CPLX_W:1])) + WIDE_W'(prod_re_prep[0]);
    bot_im_wide <= WIDE_W'(signed'(prod_im_prep[CPLX_W:1])) + WIDE_W'(prod_im_prep[0]);
  end

  // ---------------------------------------------------------------------------
  // S12: bank write ports and stage peak
  // ---------------------------------------------------------------------------
  logic [FFT_W-1:0] top_re;
  logic [FFT_W-1:0] top_im;
  logic [FFT_W-1:0] bot_re;
  logic [FFT_W-1:0] bot_im;
  logic             bfly_write;

  assign top_re     = FFT_W'(top_re_wide);
  assign top_im     = FFT_W'(top_im_wide);
  assign bot_re     = FFT_W'(bot_re_wide);
  assign bot_im     = FFT_W'(bot_im_wide);
  assign bfly_write = meta[LAST].valid && (meta[LAST].kind == OP_BFLY);

  // Bits 16 and 15 of the ones' complement magnitude
  function automatic logic [1:0] magnitude_bits(logic [FFT_W-1:0] value);
    return value[FFT_W-2:FFT_W-3] ^ {2{value[FFT_W-1]}};
  endfunction

  logic [1:0] write_peak;

  always_comb begin
    write_peak = '0;
    if (bfly_write) begin
      write_peak = magnitude_bits(top_re) | magnitude_bits(top_im) | magnitude_bits(bot_re) |
          magnitude_bits(bot_im);
    end
    if (ld_valid) begin
      write_peak = write_peak | magnitude_bits(ld_data[FFT_W-1:0]) |
          magnitude_bits(ld_data[WORD_W-1:FFT_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      wr_en  <= '0;
      wr_buf <= '0;
      peak16 <= 1'b0;
      peak15 <= 1'b0;
    end else begin
      wr_en <= '0;
      if (ld_valid) begin
        wr_en[bank_of(ld_addr)] <= 1'b1;
        wr_buf                  <= ld_buf;
      end else if (bfly_write) begin
        wr_en[bank_of(meta[LAST].a)] <= 1'b1;
        wr_en[bank_of(meta[LAST].b)] <= 1'b1;
        wr_buf                       <= meta[LAST].wr_buf;
      end
      if (peak_clear) begin
        peak16 <= 1'b0;
        peak15 <= 1'b0;
      end else begin
        peak16 <= peak16 | write_peak[1];
        peak15 <= peak15 | write_peak[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ld_valid) begin
      wr_row[bank_of(ld_addr)]  <= row_of(ld_addr);
      wr_data[bank_of(ld_addr)] <= ld_data;
    end else begin
      wr_row[bank_of(meta[LAST].a)]  <= row_of(meta[LAST].a);
      wr_data[bank_of(meta[LAST].a)] <= {top_im, top_re};
      wr_row[bank_of(meta[LAST].b)]  <= row_of(meta[LAST].b);
      wr_data[bank_of(meta[LAST].b)] <= {bot_im, bot_re};
    end
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  always_comb begin
    busy = (wr_en != '0);
    for (int s = FIRST; s <= LAST; s++) begin
      busy = busy || meta[s].valid;
    end
  end

endmodule
