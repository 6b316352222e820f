// =============================================================================
// jcs_acq_corr.sv : delay memory and twelve running correlation sums
// =============================================================================
module jcs_acq_corr
  import jcs_pkg::*;
#(
    parameter int LANES  = 1,
    parameter int TIME_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Samples of every branch, a lane that is off enters as zero
    input  logic                     sample_valid,
    input  logic        [ LANES-1:0] sample_on,
    input  logic signed [ SMP_W-1:0] sample_i    [LANES],
    input  logic signed [ SMP_W-1:0] sample_q    [LANES],
    input  logic        [TIME_W-1:0] sample_time,
    output logic                     busy,

    // Updated sums, pairs 0 to 11 on consecutive cycles
    output logic                     sum_valid,
    output logic        [       3:0] sum_pair,
    output logic                     sum_span,
    output logic        [TIME_W-1:0] sum_time,
    output logic signed [      31:0] sum_re,
    output logic signed [      31:0] sum_im,
    output logic        [      31:0] sum_energy,
    output logic signed [      31:0] sum1_re,     // correlation of branch 1 alone
    output logic signed [      31:0] sum1_im
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int DEPTH = 10240;
  localparam int ADDR_W = 14;
  // Variant S stores the fs samples whole and truncates them to 12 bits on
  // every read. Variant D rounds both branches to 9 bits before the write, so
  // one word of 36 bits holds a sample of each and the products stay exact.
  localparam int CORR_W = (LANES == 1) ? 12 : 9;
  localparam int CORR_SHIFT = SMP_W - CORR_W;
  localparam int CORR_MAX = 2 ** (CORR_W - 1) - 1;
  localparam int LANE_W = 2 * CORR_W;
  localparam int WORD_W = (LANES == 1) ? 2 * SMP_W : LANES * LANE_W;
  localparam int PROD_SHIFT = (LANES == 1) ? 4 : 0;
  localparam int PROD_W = 2 * CORR_W;
  localparam int DIFF_W = CORR_W + 1;
  localparam int TERM_W = 21;
  localparam int NUM_PAIRS = 12;
  localparam int SLOT_W = 5;
  localparam int WRITE_SLOT = 20;
  localparam int FIRST_PAIR_SLOT = 8;
  localparam int READ_LAT = 3;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [WORD_W-1:0] word_t;

  // Round half up and saturate to +-CORR_MAX
  function automatic corr_t reduce(logic signed [SMP_W-1:0] value);
    logic signed [SMP_W:0] rounded;
    rounded = ((SMP_W + 1)'(value) + (SMP_W + 1)'(2 ** (CORR_SHIFT - 1))) >>> CORR_SHIFT;
    if (rounded > (SMP_W + 1)'(CORR_MAX)) begin
      return corr_t'(CORR_MAX);
    end else if (rounded < -(SMP_W + 1)'(CORR_MAX)) begin
      return corr_t'(-CORR_MAX);
    end
    return corr_t'(rounded);
  endfunction

  function automatic corr_t lane_i(word_t word, int lane);
    if (LANES == 1) begin
      return corr_t'(signed'(word[2*SMP_W-1:SMP_W]) >>> CORR_SHIFT);
    end
    return corr_t'(word[lane*LANE_W+CORR_W+:CORR_W]);
  endfunction

  function automatic corr_t lane_q(word_t word, int lane);
    if (LANES == 1) begin
      return corr_t'(signed'(word[SMP_W-1:0]) >>> CORR_SHIFT);
    end
    return corr_t'(word[lane*LANE_W+:CORR_W]);
  endfunction

  // Sample age read in each slot. Slots 0-4 fetch x[n-Ng] for Ng = 64 .. 1024,
  // slots 5-7 the lagged samples x[n-N], slots 8-19 x[n-Ng-N] for each pair.
  function automatic logic [ADDR_W-1:0] slot_age(logic [SLOT_W-1:0] slot);
    logic   [3:0] pair;
    mode_e        mode;
    guard_e       guard;
    pair  = 4'(slot - SLOT_W'(FIRST_PAIR_SLOT));
    mode  = mode_e'(pair[3:2]);
    guard = guard_e'(pair[1:0]);
    if (slot < SLOT_W'(5)) begin
      return ADDR_W'(64) << slot;
    end else if (slot < SLOT_W'(FIRST_PAIR_SLOT)) begin
      return ADDR_W'(2048) << (slot - SLOT_W'(5));
    end
    return ADDR_W'(guard_len(mode, guard)) + ADDR_W'(fft_size(mode));
  endfunction

  // Index of the x[n-Ng] register of a pair, Ng = 64 << index
  function automatic logic [2:0] pair_guard_reg(logic [3:0] pair);
    return 3'(3'd3 + 3'(pair[3:2]) - 3'(pair[1:0]));
  endfunction

  function automatic logic [ADDR_W:0] pair_span(logic [3:0] pair);
    return (ADDR_W + 1)'(guard_len(mode_e'(pair[3:2]), guard_e'(pair[1:0]))) +
        (ADDR_W + 1)'(fft_size(mode_e'(pair[3:2])));
  endfunction

  // ---------------------------------------------------------------------------
  // Slot sequencer
  // ---------------------------------------------------------------------------
  logic  [SLOT_W-1:0] slot;
  logic               active;
  logic  [ADDR_W-1:0] wr_ptr;
  logic  [  ADDR_W:0] count;
  logic  [TIME_W-1:0] cur_time;
  word_t              cur_word;
  word_t              in_word;

  assign busy = active;

  // Delay-memory word of the arriving sample
  always_comb begin
    in_word = '0;
    for (int b = 0; b < LANES; b++) begin
      if (sample_on[b] && LANES == 1) begin
        in_word = word_t'({sample_i[b], sample_q[b]});
      end else if (sample_on[b]) begin
        in_word[b*LANE_W+:LANE_W] = {reduce(sample_i[b]), reduce(sample_q[b])};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot     <= '0;
      active   <= 1'b0;
      wr_ptr   <= '0;
      count    <= '0;
      cur_time <= '0;
      cur_word <= '0;
    end else begin
      if (sample_valid && !active) begin
        active   <= 1'b1;
        slot     <= '0;
        cur_time <= sample_time;
        cur_word <= in_word;
      end else if (active) begin
        if (slot == SLOT_W'(WRITE_SLOT)) begin
          active <= 1'b0;
          wr_ptr <= (wr_ptr == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
          if (count != (ADDR_W + 1)'(DEPTH)) begin
            count <= count + 1'b1;
          end
        end
        slot <= slot + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay memory
  // ---------------------------------------------------------------------------
  logic        [ADDR_W-1:0] age;
  logic signed [  ADDR_W:0] rd_diff;
  logic                     ram_en;
  logic                     ram_we;
  logic        [ADDR_W-1:0] ram_addr;
  word_t                    ram_wdata;
  word_t                    ram_rdata;
  word_t                    ram_rdata_q;

  assign age     = slot_age(slot);
  assign rd_diff = signed'({1'b0, wr_ptr}) - signed'({1'b0, age});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ram_en <= 1'b0;
      ram_we <= 1'b0;
    end else begin
      ram_en <= active;
      ram_we <= active && (slot == SLOT_W'(WRITE_SLOT));
    end
  end

  always_ff @(posedge clk) begin
    if (slot == SLOT_W'(WRITE_SLOT)) begin
      ram_addr <= wr_ptr;
    end else if (rd_diff < 0) begin
      ram_addr <= ADDR_W'(rd_diff + (ADDR_W + 1)'(DEPTH));
    end else begin
      ram_addr <= ADDR_W'(rd_diff);
    end
    ram_wdata <= cur_word;
  end

  jcs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    ram_rdata_q <= ram_rdata;
  end

  // ---------------------------------------------------------------------------
  // Read bookkeeping
  // ---------------------------------------------------------------------------
  // A sample older than the fill count reads as zero, so the sums after a
  // reset or restart see exactly the same terms enter and leave.
  logic  [READ_LAT-1:0]             rd_valid;
  logic  [READ_LAT-1:0][SLOT_W-1:0] rd_slot;
  logic  [READ_LAT-1:0]             rd_live;
  logic  [  SLOT_W-1:0]             got_slot;
  logic                             got_valid;
  corr_t                            got_i     [LANES];
  corr_t                            got_q     [LANES];
  corr_t                            now_i     [LANES];
  corr_t                            now_q     [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid <= '0;
    end else begin
      rd_valid <= {rd_valid[READ_LAT-2:0], active && (slot != SLOT_W'(WRITE_SLOT))};
    end
  end

  always_ff @(posedge clk) begin
    rd_slot <= {rd_slot[READ_LAT-2:0], slot};
    rd_live <= {rd_live[READ_LAT-2:0], (ADDR_W + 1)'(age) <= count};
  end

  assign got_valid = rd_valid[READ_LAT-1];
  assign got_slot  = rd_slot[READ_LAT-1];

  for (genvar b = 0; b < LANES; b++) begin : g_lane_read
    assign got_i[b] = rd_live[READ_LAT-1] ? lane_i(ram_rdata_q, b) : '0;
    assign got_q[b] = rd_live[READ_LAT-1] ? lane_q(ram_rdata_q, b) : '0;
    assign now_i[b] = lane_i(cur_word, b);
    assign now_q[b] = lane_q(cur_word, b);
  end

  // ---------------------------------------------------------------------------
  // Term pairs
  // ---------------------------------------------------------------------------
  corr_t       guard_i    [LANES] [6];
  corr_t       guard_q    [LANES] [6];
  logic        term_valid;
  logic        term_enter;
  logic  [3:0] term_pair;
  corr_t       term_ai    [LANES];
  corr_t       term_aq    [LANES];
  corr_t       term_bi    [LANES];
  corr_t       term_bq    [LANES];
  diff_t       term_di    [LANES];
  diff_t       term_dq    [LANES];
  corr_t       sel_ai     [LANES];
  corr_t       sel_aq     [LANES];
  logic  [3:0] got_pair;

  assign got_pair = 4'(got_slot - SLOT_W'(FIRST_PAIR_SLOT));

  always_ff @(posedge clk) begin
    if (got_valid && got_slot <= SLOT_W'(5)) begin
      for (int b = 0; b < LANES; b++) begin
        guard_i[b][3'(got_slot)] <= got_i[b];
        guard_q[b][3'(got_slot)] <= got_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= got_valid && (got_slot >= SLOT_W'(5));
    end
  end

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      if (got_slot < SLOT_W'(FIRST_PAIR_SLOT)) begin
        sel_ai[b] = now_i[b];
        sel_aq[b] = now_q[b];
      end else begin
        sel_ai[b] = guard_i[b][pair_guard_reg(got_pair)];
        sel_aq[b] = guard_q[b][pair_guard_reg(got_pair)];
      end
    end
  end

  always_ff @(posedge clk) begin
    term_enter <= got_slot < SLOT_W'(FIRST_PAIR_SLOT);
    term_pair  <= (got_slot < SLOT_W'(FIRST_PAIR_SLOT)) ? {2'(got_slot - SLOT_W'(5)), 2'b00} : got_pair;
    for (int b = 0; b < LANES; b++) begin
      term_ai[b] <= sel_ai[b];
      term_aq[b] <= sel_aq[b];
      term_bi[b] <= got_i[b];
      term_bq[b] <= got_q[b];
      term_di[b] <= DIFF_W'(sel_ai[b]) - DIFF_W'(got_i[b]);
      term_dq[b] <= DIFF_W'(sel_aq[b]) - DIFF_W'(got_q[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Products and powers
  // ---------------------------------------------------------------------------
  // The energy is formed as |a|^2 + |b|^2 = 2 Re(a b*) + |a - b|^2, exact in
  // integers, so two squares of the differences replace four squares.
  logic                     mul_valid;
  logic                     mul_enter;
  logic        [       3:0] mul_pair;
  logic signed [PROD_W-1:0] mul_ii    [LANES];
  logic signed [PROD_W-1:0] mul_qq    [LANES];
  logic signed [PROD_W-1:0] mul_qi    [LANES];
  logic signed [PROD_W-1:0] mul_iq    [LANES];
  logic        [PROD_W-1:0] mul_di2   [LANES];
  logic        [PROD_W-1:0] mul_dq2   [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= term_valid;
    end
  end

  always_ff @(posedge clk) begin
    mul_enter <= term_enter;
    mul_pair  <= term_pair;
    for (int b = 0; b < LANES; b++) begin
      mul_ii[b]  <= term_ai[b] * term_bi[b];
      mul_qq[b]  <= term_aq[b] * term_bq[b];
      mul_qi[b]  <= term_aq[b] * term_bi[b];
      mul_iq[b]  <= term_ai[b] * term_bq[b];
      mul_di2[b] <= PROD_W'(term_di[b] * term_di[b]);
      mul_dq2[b] <= PROD_W'(term_dq[b] * term_dq[b]);
    end
  end

  logic                   add_valid;
  logic                   add_enter;
  logic        [     3:0] add_pair;
  logic signed [PROD_W:0] add_re    [LANES];
  logic signed [PROD_W:0] add_im    [LANES];
  logic        [PROD_W:0] add_dd    [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      add_valid <= 1'b0;
    end else begin
      add_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    add_enter <= mul_enter;
    add_pair  <= mul_pair;
    for (int b = 0; b < LANES; b++) begin
      add_re[b] <= (PROD_W + 1)'(mul_ii[b]) + (PROD_W + 1)'(mul_qq[b]);
      add_im[b] <= (PROD_W + 1)'(mul_qi[b]) - (PROD_W + 1)'(mul_iq[b]);
      add_dd[b] <= (PROD_W + 1)'(mul_di2[b]) + (PROD_W + 1)'(mul_dq2[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Terms of the running sums
  // ---------------------------------------------------------------------------
  logic                     trm_valid;
  logic                     trm_enter;
  logic        [       3:0] trm_pair;
  logic signed [TERM_W-1:0] trm_re;
  logic signed [TERM_W-1:0] trm_im;
  logic        [TERM_W-1:0] trm_pow;
  logic signed [TERM_W-1:0] trm_re1;
  logic signed [TERM_W-1:0] trm_im1;

  if (LANES == 1) begin : g_term_s
    logic [PROD_W+1:0] pow_sum;

    assign pow_sum = ((PROD_W + 2)'(add_re[0]) <<< 1) + (PROD_W + 2)'(add_dd[0]);

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        trm_valid <= 1'b0;
      end else begin
        trm_valid <= add_valid;
      end
    end

    always_ff @(posedge clk) begin
      trm_enter <= add_enter;
      trm_pair  <= add_pair;
      trm_re    <= TERM_W'(add_re[0] >>> PROD_SHIFT);
      trm_im    <= TERM_W'(add_im[0] >>> PROD_SHIFT);
      trm_pow   <= TERM_W'(pow_sum >> PROD_SHIFT);
    end

    assign trm_re1 = '0;
    assign trm_im1 = '0;
  end else begin : g_term_d
    // Branch sums take one stage more, one add deep
    logic                     lane_valid;
    logic                     lane_enter;
    logic        [       3:0] lane_pair;
    logic signed [TERM_W-1:0] lane_re;
    logic signed [TERM_W-1:0] lane_im;
    logic signed [TERM_W-1:0] lane_re1;
    logic signed [TERM_W-1:0] lane_im1;
    logic        [TERM_W-1:0] lane_pow   [2];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        lane_valid <= 1'b0;
        trm_valid  <= 1'b0;
      end else begin
        lane_valid <= add_valid;
        trm_valid  <= lane_valid;
      end
    end

    always_ff @(posedge clk) begin
      lane_enter <= add_enter;
      lane_pair  <= add_pair;
      lane_re    <= TERM_W'(add_re[0]) + TERM_W'(add_re[1]);
      lane_im    <= TERM_W'(add_im[0]) + TERM_W'(add_im[1]);
      lane_re1   <= TERM_W'(add_re[1]);
      lane_im1   <= TERM_W'(add_im[1]);
      for (int b = 0; b < 2; b++) begin
        lane_pow[b] <= (TERM_W'(add_re[b]) <<< 1) + TERM_W'(add_dd[b]);
      end
    end

    always_ff @(posedge clk) begin
      trm_enter <= lane_enter;
      trm_pair  <= lane_pair;
      trm_re    <= lane_re;
      trm_im    <= lane_im;
      trm_re1   <= lane_re1;
      trm_im1   <= lane_im1;
      trm_pow   <= lane_pow[0] + lane_pow[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums
  // ---------------------------------------------------------------------------
  // The entering term of a mode arrives before the leaving terms of its pairs.
  logic signed [TERM_W-1:0] enter_re  [3];
  logic signed [TERM_W-1:0] enter_im  [3];
  logic        [TERM_W-1:0] enter_pow [3];
  logic                     dlt_valid;
  logic        [       3:0] dlt_pair;
  logic signed [  TERM_W:0] dlt_re;
  logic signed [  TERM_W:0] dlt_im;
  logic signed [  TERM_W:0] dlt_pow;

  always_ff @(posedge clk) begin
    if (trm_valid && trm_enter) begin
      enter_re[trm_pair[3:2]]  <= trm_re;
      enter_im[trm_pair[3:2]]  <= trm_im;
      enter_pow[trm_pair[3:2]] <= trm_pow;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dlt_valid <= 1'b0;
    end else begin
      dlt_valid <= trm_valid && !trm_enter;
    end
  end

  always_ff @(posedge clk) begin
    dlt_pair <= trm_pair;
    dlt_re   <= (TERM_W + 1)'(enter_re[trm_pair[3:2]]) - (TERM_W + 1)'(trm_re);
    dlt_im   <= (TERM_W + 1)'(enter_im[trm_pair[3:2]]) - (TERM_W + 1)'(trm_im);
    dlt_pow  <= signed'((TERM_W + 1)'(enter_pow[trm_pair[3:2]])) - signed'((TERM_W + 1)'(trm_pow));
  end

  // The pairs are updated in order on consecutive cycles, so each sum turns
  // in a ring, the pair under update at the head and its new sum entering at
  // the tail, where the output reads it in the next cycle.
  logic signed [31:0] acc_re [NUM_PAIRS];
  logic signed [31:0] acc_im [NUM_PAIRS];
  logic        [31:0] acc_pow[NUM_PAIRS];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        acc_re[p]  <= '0;
        acc_im[p]  <= '0;
        acc_pow[p] <= '0;
      end
    end else if (dlt_valid) begin
      for (int p = 0; p < NUM_PAIRS - 1; p++) begin
        acc_re[p]  <= acc_re[p+1];
        acc_im[p]  <= acc_im[p+1];
        acc_pow[p] <= acc_pow[p+1];
      end
      acc_re[NUM_PAIRS-1]  <= acc_re[0] + 32'(dlt_re);
      acc_im[NUM_PAIRS-1]  <= acc_im[0] + 32'(dlt_im);
      acc_pow[NUM_PAIRS-1] <= acc_pow[0] + 32'(dlt_pow);
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // Time and fill count of the sample whose terms are in flight, taken with
  // its first pair because the next sample may already be in the sequencer
  logic [       3:0] out_pair;
  logic              out_valid;
  logic [TIME_W-1:0] blk_time;
  logic [  ADDR_W:0] blk_count;

  always_ff @(posedge clk) begin
    if (trm_valid && !trm_enter && trm_pair == 4'd0) begin
      blk_time  <= cur_time;
      blk_count <= count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= dlt_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_pair <= dlt_pair;
    sum_span <= blk_count >= pair_span(dlt_pair);
    sum_time <= blk_time;
  end

  assign sum_valid  = out_valid;
  assign sum_pair   = out_pair;
  assign sum_re     = acc_re[NUM_PAIRS-1];
  assign sum_im     = acc_im[NUM_PAIRS-1];
  assign sum_energy = acc_pow[NUM_PAIRS-1];

  // ---------------------------------------------------------------------------
  // Correlation of branch 1 alone
  // ---------------------------------------------------------------------------
  if (LANES == 1) begin : g_branch1_s
    assign sum1_re = '0;
    assign sum1_im = '0;
  end else begin : g_branch1_d
    logic signed [TERM_W-1:0] enter_re1[        3];
    logic signed [TERM_W-1:0] enter_im1[        3];
    logic signed [  TERM_W:0] dlt_re1;
    logic signed [  TERM_W:0] dlt_im1;
    logic signed [      31:0] acc_re1  [NUM_PAIRS];
    logic signed [      31:0] acc_im1  [NUM_PAIRS];

    always_ff @(posedge clk) begin
      if (trm_valid && trm_enter) begin
        enter_re1[trm_pair[3:2]] <= trm_re1;
        enter_im1[trm_pair[3:2]] <= trm_im1;
      end
    end

    always_ff @(posedge clk) begin
      dlt_re1 <= (TERM_W + 1)'(enter_re1[trm_pair[3:2]]) - (TERM_W + 1)'(trm_re1);
      dlt_im1 <= (TERM_W + 1)'(enter_im1[trm_pair[3:2]]) - (TERM_W + 1)'(trm_im1);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          acc_re1[p] <= '0;
          acc_im1[p] <= '0;
        end
      end else if (dlt_valid) begin
        for (int p = 0; p < NUM_PAIRS - 1; p++) begin
          acc_re1[p] <= acc_re1[p+1];
          acc_im1[p] <= acc_im1[p+1];
        end
        acc_re1[NUM_PAIRS-1] <= acc_re1[0] + 32'(dlt_re1);
        acc_im1[NUM_PAIRS-1] <= acc_im1[0] + 32'(dlt_im1);
      end
    end

    assign sum1_re = acc_re1[NUM_PAIRS-1];
    assign sum1_im = acc_im1[NUM_PAIRS-1];
  end

endmodule
