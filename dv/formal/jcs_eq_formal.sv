// =============================================================================
// jcs_eq_formal.sv : equalizer stream and symbol accounting proof
// =============================================================================
module jcs_eq_formal
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tready
);

  // Every input of the interfaces is left undriven and made free by the script
  jcs_cfg_if  cfg ();
  jcs_ctl_if  ctl ();
  jcs_car_if  rot ();
  jcs_cplx_if grid ();
  jcs_stat_if stat ();

  logic [TDATA_W-1:0] m_axis_tdata;
  logic [TUSER_W-1:0] m_axis_tuser;
  logic               m_axis_tlast;
  logic               m_axis_tvalid;

  jcs_eq #(
      .BRANCHES(BRANCHES)
  ) u_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ctl          (ctl),
      .rot          (rot),
      .grid         (grid),
      .stat         (stat),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Properties inside jcs_eq
// -----------------------------------------------------------------------------
module jcs_eq_props
  import jcs_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               accept,
    input logic               ev_symbol_out,
    input logic               ev_drop_unlocked,
    input logic               ev_drop_busy,
    input logic               ev_drop_flush,
    input logic [        1:0] out_state,
    input logic               out_ev_symbol,
    input logic               out_ev_flush,
    input logic               begin_fill,
    input logic               flush,
    input logic [  CAR_W-1:0] fill_last_carrier,
    input logic [  SYM_W-1:0] fill_symbol,
    input logic [TDATA_W-1:0] tdata,
    input logic [TUSER_W-1:0] tuser,
    input logic               tlast,
    input logic               tvalid,
    input logic               tready,
    // Output pipeline of jcs_eq_out, for the inductive strengthening
    input logic [  CAR_W-1:0] last_carrier,
    input logic [  SYM_W-1:0] symbol,
    input logic [  CAR_W-1:0] read_index,
    input logic               reads_done,
    input logic               read_q,
    input logic [  CAR_W-1:0] read_index_q,
    input logic               fetch_valid,
    input logic [  CAR_W-1:0] fetch_index,
    input logic [        2:0] fifo_count,
    input logic [        1:0] fifo_rd_ptr,
    input logic [        1:0] fifo_wr_ptr,
    input logic [CAR_W-1:0] fifo_index[4]
);

  localparam logic [1:0] BUF_EMPTY = 2'd0;
  localparam logic [1:0] BUF_SEND = 2'd2;

  // ---------------------------------------------------------------------------
  // Windows taken against symbols out and counted drops
  // ---------------------------------------------------------------------------
  logic [1:0] held;
  logic [2:0] settled;

  assign settled = 3'(ev_symbol_out) + 3'(ev_drop_unlocked) + 3'(ev_drop_busy)
                 + 3'(ev_drop_flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= 2'(3'(held) + 3'(accept) - settled);
    end
  end

  // ---------------------------------------------------------------------------
  // Packet as filled, and the next carrier expected on the stream
  // ---------------------------------------------------------------------------
  logic [CAR_W-1:0] packet_last;
  logic [SYM_W-1:0] packet_symbol;
  logic [CAR_W-1:0] expect_index;
  logic             stall;
  logic [TDATA_W-1:0] stall_tdata;
  logic [TUSER_W-1:0] stall_tuser;
  logic             stall_tlast;
  logic [CAR_W-1:0] beat_index;
  logic [SYM_W-1:0] beat_symbol;

  assign beat_symbol = tuser[SYM_W-1:0];
  assign beat_index  = tuser[SYM_W+:CAR_W];

  always_ff @(posedge clk) begin
    if (out_state == BUF_EMPTY && begin_fill && !flush) begin
      packet_last   <= fill_last_carrier;
      packet_symbol <= fill_symbol;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_index <= '0;
      stall        <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        expect_index <= tlast ? '0 : expect_index + 1'b1;
      end
      stall       <= tvalid && !tready;
      stall_tdata <= tdata;
      stall_tuser <= tuser;
      stall_tlast <= tlast;
    end
  end

  // Index k places behind the beat on the stream
  function automatic logic [CAR_W-1:0] next_index(int k);
    return expect_index + CAR_W'(tvalid) + CAR_W'(k);
  endfunction

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst_n && started) begin
      // Every window taken is in the buffer or on its way to one event
      assert (3'(held) == 3'(out_state != BUF_EMPTY) + 3'(out_ev_symbol) + 3'(out_ev_flush)
              + settled);
      assert (held <= 2'd2);

      // TVALID and the payload are held until the handshake
      assert (!stall || (tvalid && tdata == stall_tdata && tuser == stall_tuser
                         && tlast == stall_tlast));

      // Beats leave in carrier order from 0, TLAST on the last carrier of
      // the symbol, all of one packet, and only while the buffer sends
      assert (!tvalid || out_state == BUF_SEND);
      assert (!tvalid || beat_index == expect_index);
      assert (!tvalid || tlast == (beat_index == packet_last));
      assert (!tvalid || beat_symbol == packet_symbol);

      // Inductive strengthening: the indices in flight are consecutive
      assert (out_state == BUF_SEND || (!tvalid && fifo_count == '0 && !read_q && !fetch_valid
                                        && expect_index == '0));
      assert (out_state == BUF_EMPTY || (last_carrier == packet_last && symbol == packet_symbol));
      assert (out_state == BUF_EMPTY || packet_last < CAR_W'(5617));
      assert (fifo_count <= 3'd4);
      assert (fifo_wr_ptr == fifo_rd_ptr + 2'(fifo_count));
      assert (3'(fifo_count) + 3'(fetch_valid) + 3'(read_q) <= 3'd4);
      for (int k = 0; k < 4; k++) begin
        if (k < fifo_count) begin
          assert (fifo_index[2'(fifo_rd_ptr + 2'(k))] == next_index(k));
        end
      end
      assert (!fetch_valid || fetch_index == next_index(int'(fifo_count)));
      assert (!read_q || read_index_q == next_index(int'(fifo_count) + int'(fetch_valid)));
      assert (out_state != BUF_SEND || reads_done
              || read_index == next_index(int'(fifo_count) + int'(fetch_valid) + int'(read_q)));
      assert (out_state != BUF_SEND || reads_done || read_index <= packet_last);
      assert (out_state != BUF_SEND || !reads_done
              || (14'(read_index) == 14'(packet_last) + 1'b1
                  && 14'(next_index(int'(fifo_count) + int'(fetch_valid) + int'(read_q)))
                     == 14'(packet_last) + 1'b1));
      assert (out_state != BUF_SEND
              || 14'(expect_index) + 14'(tvalid) + 14'(fifo_count) + 14'(fetch_valid) + 14'(read_q)
                 <= 14'(packet_last) + 1'b1);
    end
  end

endmodule

bind jcs_eq jcs_eq_props u_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept           (accept),
    .ev_symbol_out    (stat.ev_symbol_out),
    .ev_drop_unlocked (stat.ev_drop_unlocked),
    .ev_drop_busy     (stat.ev_drop_busy),
    .ev_drop_flush    (stat.ev_drop_flush),
    .out_state        (u_out.state),
    .out_ev_symbol    (u_out.ev_symbol_out),
    .out_ev_flush     (u_out.ev_drop_flush),
    .begin_fill       (u_out.begin_fill),
    .flush            (u_out.flush),
    .fill_last_carrier(u_out.fill_last_carrier),
    .fill_symbol      (u_out.fill_symbol),
    .tdata            (m_axis_tdata),
    .tuser            (m_axis_tuser),
    .tlast            (m_axis_tlast),
    .tvalid           (m_axis_tvalid),
    .tready           (m_axis_tready),
    .last_carrier     (u_out.last_carrier),
    .symbol           (u_out.symbol),
    .read_index       (u_out.read_index),
    .reads_done       (u_out.reads_done),
    .read_q           (u_out.read_q),
    .read_index_q     (u_out.read_index_q),
    .fetch_valid      (u_out.fetch_valid),
    .fetch_index      (u_out.fetch.index),
    .fifo_count       (u_out.u_fifo.count),
    .fifo_rd_ptr      (u_out.u_fifo.rd_ptr),
    .fifo_wr_ptr      (u_out.u_fifo.wr_ptr),
    .fifo_index       ('{u_out.u_fifo.mem[0][56-:CAR_W], u_out.u_fifo.mem[1][56-:CAR_W],
                         u_out.u_fifo.mem[2][56-:CAR_W], u_out.u_fifo.mem[3][56-:CAR_W]})
);
