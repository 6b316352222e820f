// =============================================================================
// jcs_fft_chk.sv : bank, ownership and handshake checks for jcs_fft
// =============================================================================
module jcs_fft_chk
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_BUF = 2 * BRANCHES + 1,
    localparam int BUF_W = $clog2(NUM_BUF)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                restart,
    input logic        [     NUM_BUF-1:0][1:0] owner,
    input logic                                col_en,
    input logic        [       BUF_W-1:0]      col_buf,
    input logic        [             1:0]      col_bank,
    input logic        [       BANKS-1:0]      rd_en,
    input logic        [       BUF_W-1:0]      rd_buf,
    input logic        [       BANKS-1:0]      wr_en,
    input logic        [       BUF_W-1:0]      wr_buf,
    input logic                                op_valid,
    input logic        [             1:0]      op_kind,
    input logic        [      ADDR_W-1:0]      op_a,
    input logic        [      ADDR_W-1:0]      op_b,
    input logic                                win_valid,
    input logic                                win_first,
    input logic                                win_last,
    input logic        [    BRANCH_W-1:0]      win_branch,
    input logic        [MAX_BRANCHES-1:0]      win_abort,
    input logic                                grid_valid,
    input logic                                grid_ready,
    input logic                                grid_last,
    input logic        [       EXP_W-1:0]      grid_exponent,
    input logic                                prof_valid,
    input logic                                prof_ready,
    input logic        [       BIN_W-1:0]      prof_index,
    input logic                                prof_last,
    input logic signed [       FFT_W-1:0]      prof_i,
    input logic                                car_valid,
    input logic                                car_sos,
    input logic                                car_eos,
    input desc_t                               car_desc
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || restart);

  // ---------------------------------------------------------------------------
  // Bank conflicts
  // ---------------------------------------------------------------------------
  for (genvar u = 0; u < NUM_BUF; u++) begin : g_buf
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      logic col_hit;
      logic rd_hit;
      logic wr_hit;
      assign col_hit = col_en && col_buf == BUF_W'(u) && col_bank == 2'(k);
      assign rd_hit  = rd_en[k] && rd_buf == BUF_W'(u);
      assign wr_hit  = wr_en[k] && wr_buf == BUF_W'(u);

      a_one_access :
      assert property ($onehot0({col_hit, rd_hit, wr_hit}))
      else $error("jcs_fft: two accesses to buffer %0d bank %0d", u, k);
    end
  end

  // Both words of a butterfly in different banks, one buffer read and another written
  a_operand_banks :
  assert property (op_valid && op_kind == OP_BFLY |-> bank_of(op_a) != bank_of(op_b))
  else $error("jcs_fft: butterfly operands %0d and %0d share a bank", op_a, op_b);

  a_two_reads :
  assert property (rd_en != '0 |-> $countones(rd_en) <= 2)
  else $error("jcs_fft: more than two bank reads");

  a_two_writes :
  assert property (wr_en != '0 |-> $countones(wr_en) <= 2)
  else $error("jcs_fft: more than two bank writes");

  a_out_of_place :
  assert property (rd_en != '0 && wr_en != '0 |-> rd_buf != wr_buf)
  else $error("jcs_fft: buffer %0d read and written in one cycle", rd_buf);

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  // The port shows a write a cycle after the collector decides it, so the
  // first write meets the new owner and the last write the old one.
  logic [NUM_BUF-1:0][1:0] owner_q;

  always_ff @(posedge clk) begin
    owner_q <= owner;
  end

  a_collect_owner :
  assert property (col_en |-> owner[col_buf] == OWN_COLLECT || owner_q[col_buf] == OWN_COLLECT)
  else $error("jcs_fft: collector writes buffer %0d it does not own", col_buf);

  a_read_owner :
  assert property (rd_en != '0 |-> owner[rd_buf] == OWN_ENGINE)
  else $error("jcs_fft: engine reads buffer %0d it does not own", rd_buf);

  a_write_owner :
  assert property (wr_en != '0 |-> owner[wr_buf] == OWN_ENGINE)
  else $error("jcs_fft: engine writes buffer %0d it does not own", wr_buf);

  a_buffer_index :
  assert property (col_en |-> int'(col_buf) < NUM_BUF)
  else $error("jcs_fft: buffer index out of range");

  // ---------------------------------------------------------------------------
  // Window protocol from jcs_acq
  // ---------------------------------------------------------------------------
  logic [MAX_BRANCHES-1:0] collecting;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      collecting <= '0;
    end else begin
      for (int b = 0; b < MAX_BRANCHES; b++) begin
        if (win_abort[b] || (win_valid && win_last && win_branch == BRANCH_W'(b))) begin
          collecting[b] <= 1'b0;
        end else if (win_valid && win_first && win_branch == BRANCH_W'(b)) begin
          collecting[b] <= 1'b1;
        end
      end
    end
  end

  a_first_outside :
  assert property (win_valid && win_first |-> !collecting[win_branch])
  else $error("jcs_fft: window of branch %0d starts inside another", win_branch);

  // ---------------------------------------------------------------------------
  // Grid and profile handshakes
  // ---------------------------------------------------------------------------
  logic             grid_inside;
  logic [EXP_W-1:0] grid_exp_first;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      grid_inside <= 1'b0;
    end else if (grid_valid && grid_ready) begin
      grid_inside <= !grid_last;
      if (!grid_inside) grid_exp_first <= grid_exponent;
    end
  end

  a_grid_exponent :
  assert property (grid_valid && grid_ready && grid_inside |-> grid_exponent == grid_exp_first)
  else $error("jcs_fft: grid exponent changed inside a transfer");

  a_prof_hold :
  assert property (prof_valid && !prof_ready |=> prof_valid && $stable(
      prof_index
  ) && $stable(
      prof_last
  ) && $stable(
      prof_i
  ))
  else $error("jcs_fft: profile point changed before its handshake");

  // Points leave in index order, so none is lost while the consumer stalls
  logic [BIN_W-1:0] prof_next;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      prof_next <= '0;
    end else if (prof_valid && prof_ready) begin
      prof_next <= prof_last ? '0 : prof_index + 1'b1;
    end
  end

  a_prof_order :
  assert property (prof_valid |-> prof_index == prof_next)
  else $error("jcs_fft: profile point %0d, %0d expected", prof_index, prof_next);

  // ---------------------------------------------------------------------------
  // Carrier framing
  // ---------------------------------------------------------------------------
  logic in_symbol;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      in_symbol <= 1'b0;
    end else if (car_valid) begin
      if (car_sos) in_symbol <= 1'b1;
      if (car_eos) in_symbol <= 1'b0;
    end
  end

  a_sos_first :
  assert property (car_valid && car_sos |-> !in_symbol)
  else $error("jcs_fft: start of symbol inside a symbol");

  a_carrier_inside :
  assert property (car_valid && !car_sos |-> in_symbol)
  else $error("jcs_fft: carrier outside a symbol");

  a_desc_held :
  assert property (car_valid && !car_sos |-> $stable(car_desc))
  else $error("jcs_fft: descriptor changed inside a symbol");

endmodule

// -----------------------------------------------------------------------------
// Butterfly results fit the word and the exponent fits its field
// -----------------------------------------------------------------------------
module jcs_fft_datapath_chk
  import jcs_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bfly_write,
    input logic signed [FFT_W+3:0] top_re_wide,
    input logic signed [FFT_W+3:0] top_im_wide,
    input logic signed [FFT_W+3:0] bot_re_wide,
    input logic signed [FFT_W+3:0] bot_im_wide
);

  function automatic logic fits(logic signed [FFT_W+3:0] value);
    return value >= -(2 ** (FFT_W - 1)) && value < 2 ** (FFT_W - 1);
  endfunction

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bfly_write |-> fits(
      top_re_wide
  ) && fits(
      top_im_wide
  ) && fits(
      bot_re_wide
  ) && fits(
      bot_im_wide
  ))
  else $error("jcs_fft: butterfly result overflows %0d bits", FFT_W);

endmodule

module jcs_fft_ctrl_chk
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [EXPACC_W-1:0] exp_acc,
    input logic [   EXP_W-1:0] grid_exp
);

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n) exp_acc + EXPACC_W'(grid_exp) < 32)
  else $error("jcs_fft: block exponent beyond 31");

endmodule

bind jcs_fft jcs_fft_chk #(
    .BRANCHES(BRANCHES)
) u_fft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .owner        (owner),
    .col_en       (col_en),
    .col_buf      (col_buf),
    .col_bank     (col_bank),
    .rd_en        (rd_en),
    .rd_buf       (rd_buf),
    .wr_en        (wr_en),
    .wr_buf       (wr_buf),
    .op_valid     (op_valid),
    .op_kind      (op_kind),
    .op_a         (op_a),
    .op_b         (op_b),
    .win_valid    (win.valid),
    .win_first    (win.first),
    .win_last     (win.last),
    .win_branch   (win.branch),
    .win_abort    (win.abort),
    .grid_valid   (grid.valid),
    .grid_ready   (grid.ready),
    .grid_last    (grid.last),
    .grid_exponent(grid.exponent),
    .prof_valid   (prof.valid),
    .prof_ready   (prof.ready),
    .prof_index   (prof.index),
    .prof_last    (prof.last),
    .prof_i       (prof.i),
    .car_valid    (car.valid),
    .car_sos      (car.sos),
    .car_eos      (car.eos),
    .car_desc     (car.desc)
);

bind jcs_fft_datapath jcs_fft_datapath_chk u_datapath_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bfly_write (bfly_write),
    .top_re_wide(top_re_wide),
    .top_im_wide(top_im_wide),
    .bot_re_wide(bot_re_wide),
    .bot_im_wide(bot_im_wide)
);

bind jcs_fft_ctrl jcs_fft_ctrl_chk u_ctrl_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .exp_acc (exp_acc),
    .grid_exp(grid_exp)
);
