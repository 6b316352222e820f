// =============================================================================
// jcs_apb_bfm.sv : APB4 requester with error checks
// =============================================================================
module jcs_apb_bfm
  import jcs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 psel,
    output logic                 penable,
    output logic                 pwrite,
    output logic [  PADDR_W-1:0] paddr,
    output logic [  PDATA_W-1:0] pwdata,
    output logic [PDATA_W/8-1:0] pstrb,
    input  logic [  PDATA_W-1:0] prdata,
    input  logic                 pready,
    input  logic                 pslverr
);

  localparam int TIMEOUT = 1000;

  int unsigned errors;
  int unsigned transfers;
  bit          busy;

  initial begin
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    errors    = 0;
    transfers = 0;
    busy      = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // Signals change on the falling edge, so the DUT sees them settled at the
  // rising edge and the completion is sampled half a cycle before it.
  // Sequences of the testbench run in parallel, so a transfer waits while
  // another one holds the bus. A free bus costs no time.
  task automatic transfer(input bit is_write, input logic [PADDR_W-1:0] addr,
                          input logic [PDATA_W-1:0] data, input logic [3:0] strb,
                          output logic [PDATA_W-1:0] rdata, output logic err);
    int waited;
    while (busy) @(negedge clk);
    busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = is_write ? data : $urandom();
    pstrb   = is_write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        $error("apb: no PREADY for %0d cycles at 0x%03h", TIMEOUT, addr);
        errors++;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checked accesses
  // ---------------------------------------------------------------------------
  task automatic write(input logic [PADDR_W-1:0] addr, input logic [PDATA_W-1:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [PDATA_W-1:0] unused;
    logic               err;
    transfer(1'b1, addr, data, strb, unused, err);
    if (err) begin
      $error("apb: PSLVERR on write 0x%08h to 0x%03h", data, addr);
      errors++;
    end
  endtask

  task automatic read(input logic [PADDR_W-1:0] addr, output logic [PDATA_W-1:0] data);
    logic err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (err) begin
      $error("apb: PSLVERR on read of 0x%03h", addr);
      errors++;
    end
  endtask

  task automatic read_expect(input logic [PADDR_W-1:0] addr, input logic [PDATA_W-1:0] expected,
                             input logic [PDATA_W-1:0] mask = '1);
    logic [PDATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: read 0x%08h from 0x%03h, expected 0x%08h under mask 0x%08h", data, addr,
             expected, mask);
      errors++;
    end
  endtask

  task automatic expect_error(input bit is_write, input logic [PADDR_W-1:0] addr);
    logic [PDATA_W-1:0] data;
    logic               err;
    transfer(is_write, addr, $urandom(), 4'hF, data, err);
    if (!err) begin
      $error("apb: no PSLVERR on %s of 0x%03h", is_write ? "write" : "read", addr);
      errors++;
    end
  endtask

endmodule
