// =============================================================================
// jcs_eq_stream_chk.sv : output beat order and symbol accounting
// =============================================================================
module jcs_eq_stream_chk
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
    input logic               tready
);

  localparam logic [1:0] BUF_EMPTY = 2'd0;
  localparam logic [1:0] BUF_SEND = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Windows held between acceptance and their event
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
  // Packet as filled, next carrier on the stream
  // ---------------------------------------------------------------------------
  logic [CAR_W-1:0] packet_last;
  logic [SYM_W-1:0] packet_symbol;
  logic [CAR_W-1:0] expect_index;
  logic [CAR_W-1:0] beat_index;

  assign beat_index = tuser[SYM_W+:CAR_W];

  always_ff @(posedge clk) begin
    if (out_state == BUF_EMPTY && begin_fill && !flush) begin
      packet_last   <= fill_last_carrier;
      packet_symbol <= fill_symbol;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_index <= '0;
    end else if (tvalid && tready) begin
      expect_index <= tlast ? '0 : expect_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_accounted :
  assert property (3'(held) == 3'(out_state != BUF_EMPTY) + 3'(out_ev_symbol) + 3'(out_ev_flush)
                   + settled)
  else $error("jcs_eq: %0d windows held against the buffer and the events", held);

  a_stream_held :
  assert property (tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tuser)
                   && $stable(tlast))
  else $error("jcs_eq: stream beat changed before the handshake");

  a_beat_sending :
  assert property (tvalid |-> out_state == BUF_SEND)
  else $error("jcs_eq: beat outside a sending buffer");

  a_beat_order :
  assert property (tvalid |-> beat_index == expect_index)
  else $error("jcs_eq: carrier %0d on the stream, %0d expected", beat_index, expect_index);

  a_beat_last :
  assert property (tvalid |-> tlast == (beat_index == packet_last))
  else $error("jcs_eq: TLAST on carrier %0d of %0d", beat_index, packet_last);

  a_beat_symbol :
  assert property (tvalid |-> tuser[SYM_W-1:0] == packet_symbol)
  else $error("jcs_eq: beat of symbol %0d in packet %0d", tuser[SYM_W-1:0], packet_symbol);

endmodule

bind jcs_eq jcs_eq_stream_chk u_stream_chk (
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
    .tready           (m_axis_tready)
);
