// =============================================================================
// jcs_eq_wait.sv : lookahead FIFO on a register file, front shown ahead
// =============================================================================
module jcs_eq_wait #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] rd_next;
  logic             write;
  logic             read;
  logic [WIDTH-1:0] ram_rdata;
  logic             bypass_valid;
  logic [WIDTH-1:0] bypass_data;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign full    = (count == CNT_W'(DEPTH));
  assign empty   = (count == '0);
  assign write   = push && !full;
  assign read    = pop && !empty;
  assign rd_next = read ? next_ptr(rd_ptr) : rd_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (write) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      rd_ptr <= rd_next;
      count  <= count + CNT_W'(write) - CNT_W'(read);
    end
  end

  // Front of the next cycle, read every cycle. A word written in the same
  // cycle is not yet in the register file, so it is taken from the bypass.
  jcs_ram_rf #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(wr_ptr),
      .wdata(push_data),
      .re   (1'b1),
      .raddr(rd_next),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    bypass_valid <= write && (wr_ptr == rd_next);
    bypass_data  <= push_data;
  end

  assign pop_data = bypass_valid ? bypass_data : ram_rdata;

endmodule
