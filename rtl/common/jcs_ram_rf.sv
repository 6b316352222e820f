// =============================================================================
// jcs_ram_rf.sv : two-port register file wrapper, one-cycle read
// =============================================================================
module jcs_ram_rf #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // A read of the word written in the same cycle returns the old word.
`ifdef JCS_ASAP7_REGFILE
  // ---------------------------------------------------------------------------
  // ASAP7 fakeregfile_64x64 macros, rows of tiles side by side
  // ---------------------------------------------------------------------------
  localparam int TILE_DEPTH = 64;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 6;
  localparam int TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [TILES*TILE_WIDTH-1:0]                       tile_wdata;
  logic [            ROWS-1:0][TILES*TILE_WIDTH-1:0] tile_rdata;
  logic [           ROW_W-1:0]                       write_row;
  logic [           ROW_W-1:0]                       read_row;
  logic [           ROW_W-1:0]                       read_row_q;

  assign tile_wdata = (TILES * TILE_WIDTH)'(wdata);
  assign write_row  = (ROWS > 1) ? ROW_W'(waddr >> TILE_ADDR_W) : '0;
  assign read_row   = (ROWS > 1) ? ROW_W'(raddr >> TILE_ADDR_W) : '0;
  assign rdata      = tile_rdata[read_row_q][WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (re) begin
      read_row_q <= read_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_64x64 u_regfile (
          .wclk     (clk),
          .wen_in   (we && (write_row == ROW_W'(row))),
          .waddr_in (TILE_ADDR_W'(waddr)),
          .wdata_in (tile_wdata[tile*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (TILE_ADDR_W'(raddr)),
          .rdata_out(tile_rdata[row][tile*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end
`else
  // ---------------------------------------------------------------------------
  // Flip-flops
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end
`endif

endmodule
