// =============================================================================
// jcs_fft_mem.sv : FFT buffers, four single-port banks each
// =============================================================================
module jcs_fft_mem
  import jcs_pkg::*;
#(
    parameter  int NUM_BUF = 3,
    localparam int BUF_W   = $clog2(NUM_BUF),
    localparam int BANKS   = 4,
    localparam int ROW_W   = 11,
    localparam int WORD_W  = 2 * FFT_W
) (
    input logic clk,
    input logic rst_n,

    // Collector write port
    input logic              col_en,
    input logic [ BUF_W-1:0] col_buf,
    input logic [       1:0] col_bank,
    input logic [ ROW_W-1:0] col_row,
    input logic [WORD_W-1:0] col_data,

    // Engine read port
    input  logic [BANKS-1:0]             rd_en,
    input  logic [BUF_W-1:0]             rd_buf,
    input  logic [BANKS-1:0][ ROW_W-1:0] rd_row,
    output logic [BANKS-1:0][WORD_W-1:0] rd_data,

    // Engine write port
    input logic [BANKS-1:0]             wr_en,
    input logic [BUF_W-1:0]             wr_buf,
    input logic [BANKS-1:0][ ROW_W-1:0] wr_row,
    input logic [BANKS-1:0][WORD_W-1:0] wr_data
);

  logic [NUM_BUF-1:0][BANKS-1:0][WORD_W-1:0] ram_rdata;
  logic [  BUF_W-1:0]                        rd_buf_q;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar u = 0; u < NUM_BUF; u++) begin : g_buf
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      logic              col_hit;
      logic              rd_hit;
      logic              wr_hit;
      logic              en;
      logic              we;
      logic [ ROW_W-1:0] addr;
      logic [WORD_W-1:0] wdata;

      assign col_hit = col_en && (col_buf == BUF_W'(u)) && (col_bank == 2'(k));
      assign rd_hit  = rd_en[k] && (rd_buf == BUF_W'(u));
      assign wr_hit  = wr_en[k] && (wr_buf == BUF_W'(u));
      assign en      = col_hit || rd_hit || wr_hit;
      assign we      = col_hit || wr_hit;
      assign addr    = col_hit ? col_row : (wr_hit ? wr_row[k] : rd_row[k]);
      assign wdata   = col_hit ? col_data : wr_data[k];

      jcs_ram_sp #(
          .DEPTH(2048),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(ram_rdata[u][k])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, selected by buffer and registered
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_buf_q <= '0;
    end else begin
      rd_buf_q <= rd_buf;
    end
  end

  always_ff @(posedge clk) begin
    rd_data <= ram_rdata[rd_buf_q];
  end

endmodule
