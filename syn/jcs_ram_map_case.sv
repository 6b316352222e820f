// =============================================================================
// jcs_ram_map_case.sv : one RAM geometry under random traffic
// =============================================================================
module jcs_ram_map_case #(
    parameter  int DEPTH  = 2048,
    parameter  int WIDTH  = 36,
    parameter  int CYCLES = 1000,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output int   reads,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model    [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check;

  jcs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Fill, then random reads and writes
  initial begin
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en    = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(a);
      wdata = WIDTH'({$urandom, $urandom, $urandom});
    end
    for (int c = 0; c < CYCLES - DEPTH; c++) begin
      @(negedge clk);
      en    = ($urandom % 4) != 0;
      we    = ($urandom % 3) == 0;
      addr  = ADDR_W'($urandom % DEPTH);
      wdata = WIDTH'({$urandom, $urandom, $urandom});
    end
    @(negedge clk);
    en = 1'b0;
  end

  // Compare in the cycle after each read
  initial begin
    reads  = 0;
    errors = 0;
    check  = 1'b0;
    forever begin
      @(posedge clk);
      if (check) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("%m: read %h, expected %h", rdata, expected);
          end
        end
      end
      check = en && !we;
      if (en && !we) begin
        expected = model[addr];
      end
      if (en && we) begin
        model[addr] = wdata;
      end
    end
  end

endmodule
