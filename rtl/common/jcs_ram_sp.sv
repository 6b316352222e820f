// =============================================================================
// jcs_ram_sp.sv : single-port RAM wrapper, one-cycle read
// =============================================================================
module jcs_ram_sp #(
  parameter int DEPTH = 2048,
  parameter int WIDTH = 36,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

`ifdef JCS_ASAP7_MACROS
  if (DEPTH * WIDTH > 4096) begin : g_macro
    jcs_ram_fakeram #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_fakeram (
      .clk   (clk),
      .en    (en),
      .we    (we),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
