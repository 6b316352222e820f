// =============================================================================
// jcs_fft.sv : shared memory-based FFT with block floating point
// =============================================================================
module jcs_fft
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic           clk,
    input logic           rst_n,
          jcs_cfg_if.unit cfg,
          jcs_win_if.dst  win,
          jcs_car_if.src  car,
          jcs_cplx_if.dst grid,
          jcs_cplx_if.src prof,
          jcs_stat_if.fft stat
);

  localparam int NUM_BUF = 2 * BRANCHES + 1;
  localparam int BUF_W = $clog2(NUM_BUF);

  logic restart;
  assign restart = cfg.restart;

  // ---------------------------------------------------------------------------
  // Collector and buffer ownership
  // ---------------------------------------------------------------------------
  logic                            col_en;
  logic  [   BUF_W-1:0]            col_buf;
  logic  [         1:0]            col_bank;
  logic  [   ROW_W-1:0]            col_row;
  logic  [  WORD_W-1:0]            col_data;
  logic                            job_valid;
  logic                            job_pop;
  desc_t                           job_desc;
  logic  [BRANCHES-1:0]            job_has;
  logic  [BRANCHES-1:0][BUF_W-1:0] job_buf;
  logic                            claim_req;
  logic                            claim_grant;
  logic  [   BUF_W-1:0]            claim_buf;
  logic  [ NUM_BUF-1:0]            release_mask;
  logic  [ NUM_BUF-1:0][      1:0] owner;
  logic                            overrun;

  jcs_fft_collect #(
      .BRANCHES(BRANCHES)
  ) u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .win         (win),
      .col_en      (col_en),
      .col_buf     (col_buf),
      .col_bank    (col_bank),
      .col_row     (col_row),
      .col_data    (col_data),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_desc    (job_desc),
      .job_has     (job_has),
      .job_buf     (job_buf),
      .claim_req   (claim_req),
      .claim_grant (claim_grant),
      .claim_buf   (claim_buf),
      .release_mask(release_mask),
      .owner       (owner),
      .overrun     (overrun)
  );

  assign stat.ev_overrun = overrun;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                            dp_busy;
  logic                            peak16;
  logic                            peak15;
  logic                            peak_clear;
  logic                            op_valid;
  logic  [         1:0]            op_kind;
  logic  [  ADDR_W-1:0]            op_a;
  logic  [  ADDR_W-1:0]            op_b;
  logic  [ ANGLE_W-1:0]            op_angle;
  logic                            op_inverse;
  logic  [   BUF_W-1:0]            op_rd_buf;
  logic  [   BUF_W-1:0]            op_wr_buf;
  logic  [ SCALE_W-1:0]            op_shift;
  logic  [BRANCH_W-1:0]            op_branch;
  logic  [   CAR_W-1:0]            op_index;
  logic                            op_first;
  logic                            op_last;
  logic                            ld_valid;
  logic  [   BUF_W-1:0]            ld_buf;
  logic  [  ADDR_W-1:0]            ld_addr;
  logic  [  WORD_W-1:0]            ld_data;
  desc_t                           sym_desc;
  logic  [BRANCHES-1:0][EXP_W-1:0] sym_exp;
  logic  [   EXP_W-1:0]            prof_exp;
  logic                            prof_room;

  jcs_fft_ctrl #(
      .BRANCHES(BRANCHES)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_desc    (job_desc),
      .job_has     (job_has),
      .job_buf     (job_buf),
      .claim_req   (claim_req),
      .claim_grant (claim_grant),
      .claim_buf   (claim_buf),
      .release_mask(release_mask),
      .grid        (grid),
      .dp_busy     (dp_busy),
      .peak16      (peak16),
      .peak15      (peak15),
      .peak_clear  (peak_clear),
      .op_valid    (op_valid),
      .op_kind     (op_kind),
      .op_a        (op_a),
      .op_b        (op_b),
      .op_angle    (op_angle),
      .op_inverse  (op_inverse),
      .op_rd_buf   (op_rd_buf),
      .op_wr_buf   (op_wr_buf),
      .op_shift    (op_shift),
      .op_branch   (op_branch),
      .op_index    (op_index),
      .op_first    (op_first),
      .op_last     (op_last),
      .ld_valid    (ld_valid),
      .ld_buf      (ld_buf),
      .ld_addr     (ld_addr),
      .ld_data     (ld_data),
      .sym_desc    (sym_desc),
      .sym_exp     (sym_exp),
      .prof_exp    (prof_exp),
      .prof_room   (prof_room)
  );

  // ---------------------------------------------------------------------------
  // Butterfly pipeline and buffers
  // ---------------------------------------------------------------------------
  logic        [   BANKS-1:0]             rd_en;
  logic        [   BUF_W-1:0]             rd_buf;
  logic        [   BANKS-1:0][ ROW_W-1:0] rd_row;
  logic        [   BANKS-1:0][WORD_W-1:0] rd_data;
  logic        [   BANKS-1:0]             wr_en;
  logic        [   BUF_W-1:0]             wr_buf;
  logic        [   BANKS-1:0][ ROW_W-1:0] wr_row;
  logic        [   BANKS-1:0][WORD_W-1:0] wr_data;
  logic                                   out_valid;
  logic        [         1:0]             out_kind;
  logic        [BRANCH_W-1:0]             out_branch;
  logic        [   CAR_W-1:0]             out_index;
  logic                                   out_first;
  logic                                   out_last;
  logic signed [   FFT_W-1:0]             out_i;
  logic signed [   FFT_W-1:0]             out_q;

  jcs_fft_datapath #(
      .BRANCHES(BRANCHES)
  ) u_datapath (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .op_valid  (op_valid),
      .op_kind   (op_kind),
      .op_a      (op_a),
      .op_b      (op_b),
      .op_angle  (op_angle),
      .op_inverse(op_inverse),
      .op_rd_buf (op_rd_buf),
      .op_wr_buf (op_wr_buf),
      .op_shift  (op_shift),
      .op_branch (op_branch),
      .op_index  (op_index),
      .op_first  (op_first),
      .op_last   (op_last),
      .ld_valid  (ld_valid),
      .ld_buf    (ld_buf),
      .ld_addr   (ld_addr),
      .ld_data   (ld_data),
      .rd_en     (rd_en),
      .rd_buf    (rd_buf),
      .rd_row    (rd_row),
      .rd_data   (rd_data),
      .wr_en     (wr_en),
      .wr_buf    (wr_buf),
      .wr_row    (wr_row),
      .wr_data   (wr_data),
      .peak_clear(peak_clear),
      .peak16    (peak16),
      .peak15    (peak15),
      .busy      (dp_busy),
      .out_valid (out_valid),
      .out_kind  (out_kind),
      .out_branch(out_branch),
      .out_index (out_index),
      .out_first (out_first),
      .out_last  (out_last),
      .out_i     (out_i),
      .out_q     (out_q)
  );

  jcs_fft_mem #(
      .NUM_BUF(NUM_BUF)
  ) u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .col_en  (col_en),
      .col_buf (col_buf),
      .col_bank(col_bank),
      .col_row (col_row),
      .col_data(col_data),
      .rd_en   (rd_en),
      .rd_buf  (rd_buf),
      .rd_row  (rd_row),
      .rd_data (rd_data),
      .wr_en   (wr_en),
      .wr_buf  (wr_buf),
      .wr_row  (wr_row),
      .wr_data (wr_data)
  );

  // ---------------------------------------------------------------------------
  // Carrier and profile outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      car.valid <= 1'b0;
      car.sos   <= 1'b0;
      car.eos   <= 1'b0;
      car.desc  <= '0;
    end else begin
      car.valid <= out_valid && (out_kind == OP_CAR);
      car.sos   <= out_valid && (out_kind == OP_CAR) && out_first;
      car.eos   <= out_valid && (out_kind == OP_CAR) && out_last;
      if (out_valid && out_kind == OP_CAR && out_first) begin
        car.desc <= sym_desc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && out_kind == OP_CAR) begin
      car.branch   <= out_branch;
      car.index    <= out_index;
      car.i        <= out_i;
      car.q        <= out_q;
      car.exponent <= sym_exp[out_branch];
    end
  end

  // ---------------------------------------------------------------------------
  // Profile FIFO and output register
  // ---------------------------------------------------------------------------
  // Points are issued only against free FIFO places, so a consumer that
  // lowers prof.ready stalls the read-out instead of losing points.
  localparam int PROF_DEPTH = 16;
  localparam int PROF_COUNT_W = $clog2(PROF_DEPTH + 1);

  typedef struct packed {
    logic                    last;
    logic [BIN_W-1:0]        index;
    logic signed [FFT_W-1:0] i;
    logic signed [FFT_W-1:0] q;
    logic [EXP_W-1:0]        exponent;
  } prof_point_t;

  prof_point_t                    prof_push;
  prof_point_t                    prof_head;
  logic                           prof_write;
  logic                           prof_pop;
  logic                           prof_empty;
  logic                           prof_full;
  logic        [PROF_COUNT_W-1:0] prof_count;
  logic        [PROF_COUNT_W-1:0] prof_flight;
  logic                           prof_issue;
  logic                           prof_valid_q;

  assign prof_issue = op_valid && (op_kind == OP_PROF);
  assign prof_write = out_valid && (out_kind == OP_PROF);
  assign prof_room  = (prof_count + prof_flight + PROF_COUNT_W'(prof_issue))
                    < PROF_COUNT_W'(PROF_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      prof_flight <= '0;
    end else begin
      prof_flight <= prof_flight + PROF_COUNT_W'(prof_issue) - PROF_COUNT_W'(prof_write);
    end
  end

  assign prof_push.last     = out_last;
  assign prof_push.index    = BIN_W'(out_index);
  assign prof_push.i        = out_i;
  assign prof_push.q        = out_q;
  assign prof_push.exponent = prof_exp;

  jcs_fifo #(
      .WIDTH($bits(prof_point_t)),
      .DEPTH(PROF_DEPTH)
  ) u_prof_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (restart),
      .push     (prof_write),
      .push_data(prof_push),
      .full     (prof_full),
      .pop      (prof_pop),
      .pop_data (prof_head),
      .empty    (prof_empty),
      .count    (prof_count)
  );

  assign prof_pop = !prof_empty && (!prof_valid_q || prof.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      prof_valid_q <= 1'b0;
    end else if (!prof_valid_q || prof.ready) begin
      prof_valid_q <= !prof_empty;
    end
  end

  assign prof.valid = prof_valid_q;

  always_ff @(posedge clk) begin
    if (prof_pop) begin
      prof.last     <= prof_head.last;
      prof.index    <= prof_head.index;
      prof.i        <= prof_head.i;
      prof.q        <= prof_head.q;
      prof.exponent <= prof_head.exponent;
    end
  end

  assign car.sp      = 1'b0;
  assign car.sp_sign = 1'b0;
  assign car.cp      = 1'b0;

endmodule
