// =============================================================================
// jcs_eq_comb.sv : combining, reciprocal and output scaling
// =============================================================================
module jcs_eq_comb
  import jcs_pkg::*;
#(
    localparam int HEXP_W   = 6,
    localparam int HM_W     = 16,
    localparam int CSCALE_W = 16,
    localparam int WM_W     = 16,
    localparam int WX_W     = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Pass parameters
    input logic [MAX_BRANCHES-1:0] use_branches,
    input logic [     BOOST_W-1:0] boost,
    input logic [    CSCALE_W-1:0] csi_scale,

    // Noise weight per branch, (mantissa / 2^15) * 2^exponent
    input logic [MAX_BRANCHES-1:0][WM_W-1:0] weight_mantissa,
    input logic [MAX_BRANCHES-1:0][WX_W-1:0] weight_exponent,

    // Beat in
    input logic                       in_valid,
    input logic                       in_eop,
    input logic                       in_carrier_last,
    input logic        [BRANCH_W-1:0] in_branch,
    input logic        [   CAR_W-1:0] in_index,
    input logic signed [   FFT_W-1:0] in_y_i,
    input logic signed [   FFT_W-1:0] in_y_q,
    input logic        [   EXP_W-1:0] in_y_exponent,
    input logic signed [    HM_W-1:0] in_h_i,
    input logic signed [    HM_W-1:0] in_h_q,
    input logic        [  HEXP_W-1:0] in_h_exponent,

    // Carrier out
    output logic                    out_valid,
    output logic                    out_eop,
    output logic        [CAR_W-1:0] out_index,
    output logic signed [OUT_W-1:0] out_i,
    output logic signed [OUT_W-1:0] out_q,
    output logic        [CSI_W-1:0] out_csi,
    output logic                    busy
);

  localparam int G_W = HM_W + 1;  // weighted estimate G = w * H
  localparam int PROD_W = G_W + FFT_W;  // conj(G) * Y term
  localparam int NUM_W = PROD_W + 1;  // one branch
  localparam int SUM_W = NUM_W + 1;  // both branches
  localparam int POW_W = 2 * HM_W + 1;  // Re(conj(G) * H), one branch
  localparam int PSUM_W = POW_W + 1;
  localparam int SCALE_W = 12;  // signed exponent arithmetic
  localparam int NM_W = 18;  // normalized numerator
  localparam int M_W = 16;  // normalized power
  localparam int R_W = 17;  // reciprocal
  localparam int RB_W = 18;  // reciprocal times boost
  localparam int Z_W = NM_W + RB_W + 1;
  localparam int STAGES = 15;
  localparam int CSI_FRAC = 8;  // CSI = P * csi_scale / 2^8
  localparam int CPROD_W = M_W + CSCALE_W;

  typedef logic signed [SCALE_W-1:0] scale_t;

  // Carrier tag along the pipeline
  typedef struct packed {
    logic             eop;
    logic [CAR_W-1:0] index;
  } tag_t;

  logic [STAGES:1] stage_valid;
  tag_t            stage_tag   [STAGES:1];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Count of leading bits equal to the sign, the sign bit excluded
  function automatic logic [5:0] redundant_signs(logic signed [SUM_W-1:0] value);
    logic [5:0] count;
    count = 6'(SUM_W - 1);
    for (int bit_index = 0; bit_index < SUM_W - 1; bit_index++) begin
      if (value[bit_index] != value[SUM_W-1]) begin
        count = 6'(SUM_W - 2 - bit_index);
      end
    end
    return count;
  endfunction

  function automatic logic [5:0] leading_zeros(logic [PSUM_W-1:0] value);
    logic [5:0] count;
    count = 6'(PSUM_W);
    for (int bit_index = 0; bit_index < PSUM_W; bit_index++) begin
      if (value[bit_index]) begin
        count = 6'(PSUM_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  function automatic logic signed [NUM_W-1:0] shift_num(logic signed [NUM_W-1:0] value,
                                                        scale_t distance);
    if (distance >= scale_t'(NUM_W)) begin
      return value >>> (NUM_W - 1);
    end
    return value >>> distance;
  endfunction

  function automatic logic [POW_W-1:0] shift_pow(logic [POW_W-1:0] value, scale_t distance);
    if (distance >= scale_t'(POW_W)) begin
      return '0;
    end
    return value >> distance;
  endfunction

  // value * 2^shift, rounded half up and saturated to the output width
  function automatic logic signed [OUT_W-1:0] scale_out(logic signed [Z_W-1:0] value,
                                                        scale_t shift);
    localparam int WIDE_W = Z_W + OUT_W + 1;
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] scaled;
    logic        [       6:0] distance;
    if (value == '0 || shift < -scale_t'(Z_W)) begin
      return '0;
    end
    if (shift >= scale_t'(OUT_W)) begin
      return value[Z_W-1] ? OUT_W'(-(2 ** (OUT_W - 1))) : OUT_W'(2 ** (OUT_W - 1) - 1);
    end
    distance = 7'(scale_t'(OUT_W) - shift);
    wide     = WIDE_W'(value) <<< OUT_W;
    scaled   = wide;
    if (distance != '0) begin
      scaled = (wide + (WIDE_W'(1) <<< (distance - 1'b1))) >>> distance;
    end
    if (scaled > WIDE_W'(2 ** (OUT_W - 1) - 1)) begin
      return OUT_W'(2 ** (OUT_W - 1) - 1);
    end
    if (scaled < -WIDE_W'(2 ** (OUT_W - 1))) begin
      return OUT_W'(-(2 ** (OUT_W - 1)));
    end
    return OUT_W'(scaled);
  endfunction

  // CSI = product * 2^shift, saturated to 12 bits
  function automatic logic [CSI_W-1:0] scale_csi(logic [CPROD_W-1:0] product, scale_t shift);
    logic [CPROD_W-1:0] scaled;
    if (product == '0 || shift <= -scale_t'(CPROD_W)) begin
      return '0;
    end
    if (shift >= 0) begin
      return '1;
    end
    scaled = product >> (-shift);
    if (scaled > CPROD_W'(2 ** CSI_W - 1)) begin
      return '1;
    end
    return CSI_W'(scaled);
  endfunction

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  logic combine_out;
  logic s0_valid;
  tag_t s0_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s0_valid    <= 1'b0;
      stage_valid <= '0;
    end else begin
      s0_valid    <= in_valid;
      stage_valid <= {stage_valid[STAGES-1:3], combine_out, stage_valid[1], s0_valid};
    end
  end

  always_ff @(posedge clk) begin
    s0_tag       <= '{eop: in_eop, index: in_index};
    stage_tag[1] <= s0_tag;
    for (int s = 2; s <= STAGES; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0, weighted estimate G = floor(H * m / 2^15)
  // ---------------------------------------------------------------------------
  logic signed [HM_W+WM_W:0] weighted_i;
  logic signed [HM_W+WM_W:0] weighted_q;
  logic        [   WM_W-1:0] in_weight;
  scale_t                    in_weight_exponent;

  assign in_weight          = weight_mantissa[in_branch];
  assign in_weight_exponent = scale_t'($signed(weight_exponent[in_branch]));
  assign weighted_i         = in_h_i * $signed({1'b0, in_weight});
  assign weighted_q         = in_h_q * $signed({1'b0, in_weight});

  logic signed [  G_W-1:0] s0_g_i;
  logic signed [  G_W-1:0] s0_g_q;
  logic signed [ HM_W-1:0] s0_h_i;
  logic signed [ HM_W-1:0] s0_h_q;
  logic signed [FFT_W-1:0] s0_y_i;
  logic signed [FFT_W-1:0] s0_y_q;
  scale_t                  s0_num_exponent;
  scale_t                  s0_pow_exponent;
  logic                    s0_used;
  logic                    s0_carrier_last;

  always_ff @(posedge clk) begin
    s0_g_i          <= G_W'(weighted_i >>> (WM_W - 1));
    s0_g_q          <= G_W'(weighted_q >>> (WM_W - 1));
    s0_h_i          <= in_h_i;
    s0_h_q          <= in_h_q;
    s0_y_i          <= in_y_i;
    s0_y_q          <= in_y_q;
    s0_num_exponent <= scale_t'(in_h_exponent) + scale_t'(in_y_exponent) + in_weight_exponent;
    s0_pow_exponent <= scale_t'(in_h_exponent) + scale_t'(in_h_exponent) + in_weight_exponent;
    s0_used         <= use_branches[in_branch];
    s0_carrier_last <= in_carrier_last;
  end

  // ---------------------------------------------------------------------------
  // Stage 1, products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] s1_ii;
  logic signed [PROD_W-1:0] s1_qq;
  logic signed [PROD_W-1:0] s1_iq;
  logic signed [PROD_W-1:0] s1_qi;
  logic        [ POW_W-1:0] s1_pow_i;
  logic        [ POW_W-1:0] s1_pow_q;
  scale_t                   s1_num_exponent;
  scale_t                   s1_pow_exponent;
  logic                     s1_used;
  logic                     s1_carrier_last;

  always_ff @(posedge clk) begin
    s1_ii           <= s0_g_i * s0_y_i;
    s1_qq           <= s0_g_q * s0_y_q;
    s1_iq           <= s0_g_i * s0_y_q;
    s1_qi           <= s0_g_q * s0_y_i;
    s1_pow_i        <= POW_W'(s0_g_i * s0_h_i);
    s1_pow_q        <= POW_W'(s0_g_q * s0_h_q);
    s1_num_exponent <= s0_num_exponent;
    s1_pow_exponent <= s0_pow_exponent;
    s1_used         <= s0_used;
    s1_carrier_last <= s0_carrier_last;
  end

  // ---------------------------------------------------------------------------
  // Stage 2, conj(H) * Y and |H|^2 of one branch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    used;
    logic signed [NUM_W-1:0] num_i;
    logic signed [NUM_W-1:0] num_q;
    logic [POW_W-1:0]        pow;
    scale_t                  num_exponent;
    scale_t                  pow_exponent;
  } term_t;

  term_t s2_term;
  logic  s2_carrier_last;

  always_ff @(posedge clk) begin
    s2_term.used         <= s1_used;
    s2_term.num_i        <= NUM_W'(s1_ii) + NUM_W'(s1_qq);
    s2_term.num_q        <= NUM_W'(s1_iq) - NUM_W'(s1_qi);
    s2_term.pow          <= s1_pow_i + s1_pow_q;
    s2_term.num_exponent <= s1_num_exponent;
    s2_term.pow_exponent <= s1_pow_exponent;
    s2_carrier_last      <= s1_carrier_last;
  end

  // ---------------------------------------------------------------------------
  // Stage 3, pair the branch terms of one carrier
  // ---------------------------------------------------------------------------
  term_t  held;
  logic   held_valid;
  term_t  first_term;
  scale_t num_max;
  scale_t pow_max;

  assign combine_out = stage_valid[2] && s2_carrier_last;
  assign first_term  = (held_valid && held.used) ? held : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
    end else if (stage_valid[2]) begin
      held_valid <= !s2_carrier_last;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2] && !s2_carrier_last) begin
      held <= s2_term;
    end
  end

  // An unused term takes the other's exponents, so it never moves the sum
  always_comb begin
    if (!s2_term.used) begin
      num_max = first_term.num_exponent;
      pow_max = first_term.pow_exponent;
    end else if (!first_term.used) begin
      num_max = s2_term.num_exponent;
      pow_max = s2_term.pow_exponent;
    end else begin
      num_max = (first_term.num_exponent > s2_term.num_exponent) ? first_term.num_exponent
                                                                 : s2_term.num_exponent;
      pow_max = (first_term.pow_exponent > s2_term.pow_exponent) ? first_term.pow_exponent
                                                                 : s2_term.pow_exponent;
    end
  end

  logic signed [NUM_W-1:0] s3_num_i        [2];
  logic signed [NUM_W-1:0] s3_num_q        [2];
  logic        [POW_W-1:0] s3_pow          [2];
  scale_t                  s3_num_shift    [2];
  scale_t                  s3_pow_shift    [2];
  scale_t                  s3_num_exponent;
  scale_t                  s3_pow_exponent;

  always_ff @(posedge clk) begin
    s3_num_i[0]     <= first_term.num_i;
    s3_num_q[0]     <= first_term.num_q;
    s3_pow[0]       <= first_term.pow;
    s3_num_i[1]     <= s2_term.used ? s2_term.num_i : '0;
    s3_num_q[1]     <= s2_term.used ? s2_term.num_q : '0;
    s3_pow[1]       <= s2_term.used ? s2_term.pow : '0;
    s3_num_shift[0] <= num_max - first_term.num_exponent;
    s3_num_shift[1] <= num_max - s2_term.num_exponent;
    s3_pow_shift[0] <= pow_max - first_term.pow_exponent;
    s3_pow_shift[1] <= pow_max - s2_term.pow_exponent;
    s3_num_exponent <= num_max;
    s3_pow_exponent <= pow_max;
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5, exponent alignment and sum
  // ---------------------------------------------------------------------------
  logic signed [NUM_W-1:0] s4_num_i        [2];
  logic signed [NUM_W-1:0] s4_num_q        [2];
  logic        [POW_W-1:0] s4_pow          [2];
  scale_t                  s4_num_exponent;
  scale_t                  s4_pow_exponent;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      s4_num_i[t] <= shift_num(s3_num_i[t], s3_num_shift[t]);
      s4_num_q[t] <= shift_num(s3_num_q[t], s3_num_shift[t]);
      s4_pow[t]   <= shift_pow(s3_pow[t], s3_pow_shift[t]);
    end
    s4_num_exponent <= s3_num_exponent;
    s4_pow_exponent <= s3_pow_exponent;
  end

  logic signed [ SUM_W-1:0] s5_num_i;
  logic signed [ SUM_W-1:0] s5_num_q;
  logic        [PSUM_W-1:0] s5_pow;
  scale_t                   s5_exponent;
  scale_t                   s5_pow_exponent;

  always_ff @(posedge clk) begin
    s5_num_i        <= SUM_W'(s4_num_i[0]) + SUM_W'(s4_num_i[1]);
    s5_num_q        <= SUM_W'(s4_num_q[0]) + SUM_W'(s4_num_q[1]);
    s5_pow          <= PSUM_W'(s4_pow[0]) + PSUM_W'(s4_pow[1]);
    s5_exponent     <= s4_num_exponent - s4_pow_exponent;
    s5_pow_exponent <= s4_pow_exponent;
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7, normalization
  // ---------------------------------------------------------------------------
  logic signed [ SUM_W-1:0] s6_num_i;
  logic signed [ SUM_W-1:0] s6_num_q;
  logic        [PSUM_W-1:0] s6_pow;
  logic        [       5:0] s6_num_lead;
  logic        [       5:0] s6_pow_lead;
  scale_t                   s6_exponent;
  scale_t                   s6_pow_exponent;
  logic        [       5:0] lead_i;
  logic        [       5:0] lead_q;

  assign lead_i = redundant_signs(s5_num_i);
  assign lead_q = redundant_signs(s5_num_q);

  always_ff @(posedge clk) begin
    s6_num_i        <= s5_num_i;
    s6_num_q        <= s5_num_q;
    s6_pow          <= s5_pow;
    s6_num_lead     <= (lead_i < lead_q) ? lead_i : lead_q;
    s6_pow_lead     <= leading_zeros(s5_pow);
    s6_exponent     <= s5_exponent;
    s6_pow_exponent <= s5_pow_exponent;
  end

  // N = Nm * 2^(SUM_W - NM_W - lead), P = m * 2^(PSUM_W - M_W - lead)
  logic signed [NM_W-1:0] s7_num_i;
  logic signed [NM_W-1:0] s7_num_q;
  logic        [ M_W-1:0] s7_pow;
  scale_t                 s7_shift;
  scale_t                 s7_csi_shift;

  always_ff @(posedge clk) begin
    s7_num_i <= NM_W'((s6_num_i <<< s6_num_lead) >>> (SUM_W - NM_W));
    s7_num_q <= NM_W'((s6_num_q <<< s6_num_lead) >>> (SUM_W - NM_W));
    s7_pow <= M_W'((s6_pow << s6_pow_lead) >> (PSUM_W - M_W));
    s7_shift     <= s6_exponent + scale_t'(SUM_W - NM_W) - scale_t'(s6_num_lead)
                  - scale_t'(PSUM_W - M_W) + scale_t'(s6_pow_lead) - scale_t'(18);
    s7_csi_shift <= scale_t'(PSUM_W - M_W) - scale_t'(s6_pow_lead) + s6_pow_exponent
                  - scale_t'(CSI_FRAC);
  end

  // ---------------------------------------------------------------------------
  // Stages 8 to 13, reciprocal by table and one Newton step
  // ---------------------------------------------------------------------------
  logic [R_W-1:0] seed;

  jcs_eq_recip_rom u_rom (
      .index(s7_pow[M_W-2-:7]),
      .seed (seed)
  );

  // Numerator, shift and CSI wait beside the reciprocal
  localparam int WAIT = 6;

  logic signed [   NM_W-1:0] wait_num_i  [8+WAIT-1:8];
  logic signed [   NM_W-1:0] wait_num_q  [8+WAIT-1:8];
  scale_t                    wait_shift  [8+WAIT-1:8];
  logic        [  CSI_W-1:0] wait_csi    [8+WAIT-1:9];
  logic        [ 8+WAIT-1:8] wait_zero;

  // CSI product in stage 8, scaled in stage 9
  logic        [CPROD_W-1:0] csi_product;
  scale_t                    csi_shift;

  always_ff @(posedge clk) begin
    csi_product <= s7_pow * csi_scale;
    csi_shift   <= s7_csi_shift;
    wait_csi[9] <= scale_csi(csi_product, csi_shift);
    for (int s = 10; s < 8 + WAIT; s++) begin
      wait_csi[s] <= wait_csi[s-1];
    end
  end

  always_ff @(posedge clk) begin
    wait_num_i[8] <= s7_num_i;
    wait_num_q[8] <= s7_num_q;
    wait_shift[8] <= s7_shift;
    wait_zero[8]  <= (s7_pow == '0);
    for (int s = 9; s < 8 + WAIT; s++) begin
      wait_num_i[s] <= wait_num_i[s-1];
      wait_num_q[s] <= wait_num_q[s-1];
      wait_shift[s] <= wait_shift[s-1];
      wait_zero[s]  <= wait_zero[s-1];
    end
  end

  logic        [        R_W-1:0] s8_seed;
  logic        [        M_W-1:0] s8_pow;
  logic        [        R_W-1:0] s9_seed;
  logic        [    M_W+R_W-1:0] s9_product;
  logic        [        R_W-1:0] s10_seed;
  logic signed [        R_W-1:0] s10_error;
  logic        [        R_W-1:0] s11_seed;
  logic signed [        2*R_W:0] s11_correction;
  logic        [        R_W-1:0] s12_recip;
  logic        [R_W+BOOST_W-1:0] s13_recip_boost;
  logic signed [      M_W+R_W:0] newton_error;

  // 2^31 - m * seed is small, within 2^23, so it is kept at 2^-8 resolution
  assign newton_error = (M_W + R_W + 1)'(33'h0_8000_0000) - $signed({1'b0, s9_product});

  always_ff @(posedge clk) begin
    s8_seed         <= seed;
    s8_pow          <= s7_pow;
    s9_seed         <= s8_seed;
    s9_product      <= s8_pow * s8_seed;
    s10_seed        <= s9_seed;
    s10_error       <= R_W'(newton_error >>> 8);
    s11_seed        <= s10_seed;
    s11_correction  <= $signed({1'b0, s10_seed}) * s10_error;
    s12_recip       <= s11_seed + R_W'(s11_correction >>> 23);
    s13_recip_boost <= s12_recip * boost;
  end

  // ---------------------------------------------------------------------------
  // Stages 14 and 15, Z = Nm * recip * boost, scaled to Q3.12
  // ---------------------------------------------------------------------------
  logic        [ RB_W-1:0] recip_boost;
  logic signed [  Z_W-1:0] s14_z_i;
  logic signed [  Z_W-1:0] s14_z_q;
  scale_t                  s14_shift;
  logic        [CSI_W-1:0] s14_csi;
  logic                    s14_zero;

  assign recip_boost = RB_W'(s13_recip_boost >> 11);

  always_ff @(posedge clk) begin
    s14_z_i   <= wait_num_i[13] * $signed({1'b0, recip_boost});
    s14_z_q   <= wait_num_q[13] * $signed({1'b0, recip_boost});
    s14_shift <= wait_shift[13];
    s14_csi   <= wait_csi[13];
    s14_zero  <= wait_zero[13];
  end

  always_ff @(posedge clk) begin
    out_i   <= s14_zero ? '0 : scale_out(s14_z_i, s14_shift);
    out_q   <= s14_zero ? '0 : scale_out(s14_z_q, s14_shift);
    out_csi <= s14_csi;
  end

  assign out_valid = stage_valid[STAGES];
  assign out_eop   = stage_tag[STAGES].eop;
  assign out_index = stage_tag[STAGES].index;
  assign busy      = s0_valid || (|stage_valid);

endmodule
