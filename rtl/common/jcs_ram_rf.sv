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
  // ASAP7 fakeregfile_64x64 macros side by side
  // ---------------------------------------------------------------------------
  localparam int TILE_DEPTH = 64;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 6;
  localparam int TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  if (DEPTH > TILE_DEPTH) begin : g_depth_error
    $error("jcs_ram_rf: DEPTH %0d exceeds one fakeregfile_64x64 row", DEPTH);
  end

  logic [TILES*TILE_WIDTH-1:0] tile_wdata;
  logic [TILES*TILE_WIDTH-1:0] tile_rdata;

  assign tile_wdata = (TILES * TILE_WIDTH)'(wdata);
  assign rdata      = tile_rdata[WIDTH-1:0];

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    fakeregfile_64x64 u_regfile (
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (TILE_ADDR_W'(waddr)),
        .wdata_in (tile_wdata[tile*TILE_WIDTH+:TILE_WIDTH]),
        .wmask_in ({TILE_WIDTH{1'b1}}),
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (TILE_ADDR_W'(raddr)),
        .rdata_out(tile_rdata[tile*TILE_WIDTH+:TILE_WIDTH])
    );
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
