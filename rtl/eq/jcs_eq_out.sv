// =============================================================================
// jcs_eq_out.sv : one-symbol output buffer and AXI4-Stream master
// =============================================================================
module jcs_eq_out
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Pass control
    input  logic                      begin_fill,
    input  logic        [  SYM_W-1:0] fill_symbol,
    input  logic signed [SHIFT_W-1:0] fill_shift,
    input  logic                      fill_disc,
    input  logic                      fill_disc_late,
    input  logic        [  CAR_W-1:0] fill_last_carrier,
    output logic                      empty,

    // Carrier in
    input logic                    in_valid,
    input logic                    in_eop,
    input logic        [CAR_W-1:0] in_index,
    input logic signed [OUT_W-1:0] in_i,
    input logic signed [OUT_W-1:0] in_q,
    input logic        [CSI_W-1:0] in_csi,

    // Stream
    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TUSER_W-1:0] m_axis_tuser,
    output logic               m_axis_tlast,
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,

    // Events
    output logic ev_symbol_out,
    output logic ev_drop_flush
);

  localparam int DEPTH = 5617;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = CSI_W + 2 * OUT_W;
  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_SEND  = 2'd2
  } buf_state_e;

  typedef struct packed {
    logic [CAR_W-1:0]  index;
    logic [WORD_W-1:0] word;
  } beat_t;

  buf_state_e                state;
  logic        [  SYM_W-1:0] symbol;
  logic signed [SHIFT_W-1:0] shift;
  logic                      disc;
  logic        [  CAR_W-1:0] last_carrier;
  logic        [  CAR_W-1:0] read_index;
  logic                      reads_done;
  logic                      read_issue;
  logic                      write;
  logic        [ WORD_W-1:0] ram_rdata;
  logic                      read_q;
  logic        [  CAR_W-1:0] read_index_q;
  logic                      fetch_valid;
  beat_t                     fetch;
  logic                      fifo_full;
  logic                      fifo_empty;
  logic                      fifo_pop;
  beat_t                     fifo_head;
  logic        [COUNT_W-1:0] fifo_count;
  logic        [COUNT_W-1:0] in_flight;
  logic                      handshake;
  logic                      load;
  logic                      tvalid_q;

  assign empty     = (state == BUF_EMPTY);
  assign handshake = tvalid_q && m_axis_tready;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= BUF_EMPTY;
      ev_symbol_out <= 1'b0;
      ev_drop_flush <= 1'b0;
    end else begin
      ev_symbol_out <= 1'b0;
      ev_drop_flush <= 1'b0;
      case (state)
        BUF_EMPTY: begin
          if (begin_fill && !flush) begin
            state <= BUF_FILL;
          end
        end
        BUF_FILL: begin
          if (flush) begin
            state         <= BUF_EMPTY;
            ev_drop_flush <= 1'b1;
          end else if (in_valid && in_eop) begin
            state <= BUF_SEND;
          end
        end
        BUF_SEND: begin
          // A restart lets the packet on the stream finish
          if (handshake && m_axis_tlast) begin
            state         <= BUF_EMPTY;
            ev_symbol_out <= 1'b1;
          end
        end
        default: state <= BUF_EMPTY;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == BUF_EMPTY && begin_fill) begin
      symbol       <= fill_symbol;
      shift        <= fill_shift;
      disc         <= fill_disc;
      last_carrier <= fill_last_carrier;
    end else if (state == BUF_FILL && fill_disc_late) begin
      disc <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer RAM, written while filling and read while sending
  // ---------------------------------------------------------------------------
  assign write = (state == BUF_FILL) && in_valid && !flush;
  assign in_flight = COUNT_W'(read_q) + COUNT_W'(fetch_valid);
  assign read_issue = (state == BUF_SEND) && !reads_done
                    && ((fifo_count + in_flight) < COUNT_W'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || state != BUF_SEND) begin
      read_index <= '0;
      reads_done <= 1'b0;
    end else if (read_issue) begin
      read_index <= read_index + 1'b1;
      reads_done <= (read_index == last_carrier);
    end
  end

  jcs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .en   (write || read_issue),
      .we   (write),
      .addr (ADDR_W'(write ? in_index : read_index)),
      .wdata({in_csi, in_q, in_i}),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      read_q      <= read_issue;
      fetch_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= read_index;
    fetch.index  <= read_index_q;
    fetch.word   <= ram_rdata;
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  jcs_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (fetch_valid),
      .push_data(fetch),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign load     = !tvalid_q || m_axis_tready;
  assign fifo_pop = load && !fifo_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
    end else if (load) begin
      tvalid_q <= !fifo_empty;
    end
  end

  // TVALID is also masked in the first reset cycle, before the register clears
  assign m_axis_tvalid = tvalid_q && rst_n;

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      m_axis_tdata <= TDATA_W'(fifo_head.word);
    end
  end

  // Sideband reset so that it is known from reset on, not only after a beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tuser <= '0;
      m_axis_tlast <= 1'b0;
    end else if (fifo_pop) begin
      m_axis_tuser <= {disc, shift, fifo_head.index, symbol};
      m_axis_tlast <= (fifo_head.index == last_carrier);
    end
  end

endmodule
