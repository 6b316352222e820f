// =============================================================================
// jcs_ram_sp.sv : single-port RAM wrapper, one-cycle read
// =============================================================================
module jcs_ram_sp #(
    parameter  int DEPTH  = 2048,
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

  // Arrays over the flow's 4,096-bit limit become ASAP7 macros in synthesis
`ifdef JCS_ASAP7_MACROS
  localparam bit MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit MACRO = 1'b0;
`endif

  if (MACRO) begin : g_macro
`ifdef JCS_ASAP7_MACROS
    jcs_ram_fakeram #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_fakeram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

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
