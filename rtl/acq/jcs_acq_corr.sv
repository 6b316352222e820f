// =============================================================================
// jcs_acq_corr.sv : delay memory and twelve running correlation sums
// =============================================================================
module jcs_acq_corr
  import jcs_pkg::*;
#(
    parameter int TIME_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Primary branch samples
    input  logic                     sample_valid,
    input  logic signed [ SMP_W-1:0] sample_i,
    input  logic signed [ SMP_W-1:0] sample_q,
    input  logic        [TIME_W-1:0] sample_time,
    output logic                     busy,

    // Updated sums, pairs 0 to 11 on consecutive cycles
    output logic                     sum_valid,
    output logic        [       3:0] sum_pair,
    output logic                     sum_span,
    output logic        [TIME_W-1:0] sum_time,
    output logic signed [      31:0] sum_re,
    output logic signed [      31:0] sum_im,
    output logic        [      31:0] sum_energy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int DEPTH = 10240;
  localparam int ADDR_W = 14;
  localparam int CORR_W = 12;
  localparam int CORR_SHIFT = SMP_W - CORR_W;
  localparam int PROD_SHIFT = 4;
  localparam int PROD_W = 2 * CORR_W;
  localparam int TERM_W = PROD_W + 1 - PROD_SHIFT;
  localparam int NUM_PAIRS = 12;
  localparam int SLOT_W = 5;
  localparam int WRITE_SLOT = 20;
  localparam int FIRST_PAIR_SLOT = 8;
  localparam int READ_LAT = 3;

  typedef logic signed [CORR_W-1:0] corr_t;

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
  logic        [SLOT_W-1:0] slot;
  logic                     active;
  logic        [ADDR_W-1:0] wr_ptr;
  logic        [  ADDR_W:0] count;
  logic        [TIME_W-1:0] cur_time;
  logic signed [ SMP_W-1:0] cur_i;
  logic signed [ SMP_W-1:0] cur_q;

  assign busy = active;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot     <= '0;
      active   <= 1'b0;
      wr_ptr   <= '0;
      count    <= '0;
      cur_time <= '0;
      cur_i    <= '0;
      cur_q    <= '0;
    end else begin
      if (sample_valid && !active) begin
        active   <= 1'b1;
        slot     <= '0;
        cur_time <= sample_time;
        cur_i    <= sample_i;
        cur_q    <= sample_q;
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
  logic        [ ADDR_W-1:0] age;
  logic signed [   ADDR_W:0] rd_diff;
  logic                      ram_en;
  logic                      ram_we;
  logic        [ ADDR_W-1:0] ram_addr;
  logic        [2*SMP_W-1:0] ram_wdata;
  logic        [2*SMP_W-1:0] ram_rdata;
  logic        [2*SMP_W-1:0] ram_rdata_q;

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
    ram_wdata <= {cur_i, cur_q};
  end

  jcs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(2 * SMP_W)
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
  corr_t                            got_i;
  corr_t                            got_q;
  corr_t                            now_i;
  corr_t                            now_q;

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
  assign got_slot = rd_slot[READ_LAT-1];
  assign got_i     = rd_live[READ_LAT-1] ? corr_t'(signed'(ram_rdata_q[2*SMP_W-1:SMP_W]) >>> CORR_SHIFT) : '0;
  assign got_q = rd_live[READ_LAT-1] ? corr_t'(signed'(ram_rdata_q[SMP_W-1:0]) >>> CORR_SHIFT) : '0;
  assign now_i = corr_t'(cur_i >>> CORR_SHIFT);
  assign now_q = corr_t'(cur_q >>> CORR_SHIFT);

  // ---------------------------------------------------------------------------
  // Term pairs
  // ---------------------------------------------------------------------------
  corr_t       guard_i    [6];
  corr_t       guard_q    [6];
  logic        term_valid;
  logic        term_enter;
  logic  [3:0] term_pair;
  corr_t       term_ai;
  corr_t       term_aq;
  corr_t       term_bi;
  corr_t       term_bq;
  logic  [3:0] got_pair;

  assign got_pair = 4'(got_slot - SLOT_W'(FIRST_PAIR_SLOT));

  always_ff @(posedge clk) begin
    if (got_valid && got_slot <= SLOT_W'(5)) begin
      guard_i[3'(got_slot)] <= got_i;
      guard_q[3'(got_slot)] <= got_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= got_valid && (got_slot >= SLOT_W'(5));
    end
  end

  always_ff @(posedge clk) begin
    term_bi <= got_i;
    term_bq <= got_q;
    if (got_slot < SLOT_W'(FIRST_PAIR_SLOT)) begin
      term_enter <= 1'b1;
      term_pair  <= {2'(got_slot - SLOT_W'(5)), 2'b00};
      term_ai    <= now_i;
      term_aq    <= now_q;
    end else begin
      term_enter <= 1'b0;
      term_pair  <= got_pair;
      term_ai    <= guard_i[pair_guard_reg(got_pair)];
      term_aq    <= guard_q[pair_guard_reg(got_pair)];
    end
  end

  // ---------------------------------------------------------------------------
  // Products and powers
  // ---------------------------------------------------------------------------
  logic                     mul_valid;
  logic                     mul_enter;
  logic        [       3:0] mul_pair;
  logic signed [PROD_W-1:0] mul_ii;
  logic signed [PROD_W-1:0] mul_qq;
  logic signed [PROD_W-1:0] mul_qi;
  logic signed [PROD_W-1:0] mul_iq;
  logic        [PROD_W-1:0] mul_ai2;
  logic        [PROD_W-1:0] mul_aq2;
  logic        [PROD_W-1:0] mul_bi2;
  logic        [PROD_W-1:0] mul_bq2;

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
    mul_ii    <= term_ai * term_bi;
    mul_qq    <= term_aq * term_bq;
    mul_qi    <= term_aq * term_bi;
    mul_iq    <= term_ai * term_bq;
    mul_ai2   <= PROD_W'(term_ai * term_ai);
    mul_aq2   <= PROD_W'(term_aq * term_aq);
    mul_bi2   <= PROD_W'(term_bi * term_bi);
    mul_bq2   <= PROD_W'(term_bq * term_bq);
  end

  logic                   add_valid;
  logic                   add_enter;
  logic        [     3:0] add_pair;
  logic signed [PROD_W:0] add_re;
  logic signed [PROD_W:0] add_im;
  logic        [PROD_W:0] add_pa;
  logic        [PROD_W:0] add_pb;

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
    add_re    <= (PROD_W + 1)'(mul_ii) + (PROD_W + 1)'(mul_qq);
    add_im    <= (PROD_W + 1)'(mul_qi) - (PROD_W + 1)'(mul_iq);
    add_pa    <= (PROD_W + 1)'(mul_ai2) + (PROD_W + 1)'(mul_aq2);
    add_pb    <= (PROD_W + 1)'(mul_bi2) + (PROD_W + 1)'(mul_bq2);
  end

  logic                     trm_valid;
  logic                     trm_enter;
  logic        [       3:0] trm_pair;
  logic signed [TERM_W-1:0] trm_re;
  logic signed [TERM_W-1:0] trm_im;
  logic        [TERM_W-1:0] trm_pow;
  logic        [PROD_W+1:0] pow_sum;

  assign pow_sum = (PROD_W + 2)'(add_pa) + (PROD_W + 2)'(add_pb);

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
    trm_re    <= TERM_W'(add_re >>> PROD_SHIFT);
    trm_im    <= TERM_W'(add_im >>> PROD_SHIFT);
    trm_pow   <= TERM_W'(pow_sum >> PROD_SHIFT);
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
      acc_re[dlt_pair]  <= acc_re[dlt_pair] + 32'(dlt_re);
      acc_im[dlt_pair]  <= acc_im[dlt_pair] + 32'(dlt_im);
      acc_pow[dlt_pair] <= acc_pow[dlt_pair] + 32'(dlt_pow);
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
  assign sum_re     = acc_re[out_pair];
  assign sum_im     = acc_im[out_pair];
  assign sum_energy = acc_pow[out_pair];

endmodule
