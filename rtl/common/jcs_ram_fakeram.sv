// =============================================================================
// jcs_ram_fakeram.sv : tiling of ASAP7 fakeram7_2048x39 macros
// =============================================================================
module jcs_ram_fakeram #(
    parameter  int DEPTH  = 8192,
    parameter  int WIDTH  = 36,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  logic [       ROW_W-1:0] row;
  logic [       ROW_W-1:0] row_q;
  logic [MACRO_ADDR_W-1:0] word;
  logic [       PAD_W-1:0] wdata_pad;
  logic [       PAD_W-1:0] rdata_row [ROWS];

  if (ROWS > 1) begin : g_row
    assign row  = addr[ADDR_W-1:MACRO_ADDR_W];
    assign word = addr[MACRO_ADDR_W-1:0];
  end else begin : g_one_row
    assign row  = '0;
    assign word = MACRO_ADDR_W'(addr);
  end

  assign wdata_pad = PAD_W'(wdata);

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_rows
    for (genvar c = 0; c < COLS; c++) begin : g_cols
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en && (row == ROW_W'(r))),
          .we_in  (we),
          .addr_in(word),
          .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  assign rdata = WIDTH'(rdata_row[row_q]);

endmodule
