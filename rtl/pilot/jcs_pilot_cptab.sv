// =============================================================================
// jcs_pilot_cptab.sv : continual-pilot table prefetch for one symbol
// =============================================================================
module jcs_pilot_cptab
  import jcs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic [   BANK_W-1:0] bank,
    input  logic [CP_ADDR_W-1:0] base,
    input  logic [ CP_LEN_W-1:0] length,
    output logic                 tbl_rd,
    output logic [   BANK_W-1:0] tbl_bank,
    output logic [CP_ADDR_W-1:0] tbl_addr,
    input  logic [    CAR_W-1:0] tbl_data,
    output logic                 head_valid,
    output logic [    CAR_W-1:0] head,
    input  logic                 pop,
    output logic                 pending
);

  // Six entries cover the three cycles from request to FIFO, so one entry
  // per cycle can be consumed without a bubble.
  localparam int DEPTH = 6;
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [ CP_LEN_W-1:0] remaining;
  logic [CP_ADDR_W-1:0] next_addr;
  logic [          1:0] arrive_pipe;
  logic                 fifo_empty;
  logic                 fifo_full;
  logic [    CNT_W-1:0] fifo_count;
  logic [    CNT_W-1:0] reserved;
  logic                 issue;

  assign reserved = fifo_count + CNT_W'(tbl_rd) + CNT_W'(arrive_pipe[0]) + CNT_W'(arrive_pipe[1]);
  assign issue    = (remaining != '0) && (reserved < CNT_W'(DEPTH));

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining   <= '0;
      tbl_rd      <= 1'b0;
      arrive_pipe <= '0;
    end else begin
      arrive_pipe <= {arrive_pipe[0], tbl_rd};
      if (start) begin
        remaining <= length;
        tbl_rd    <= 1'b0;
      end else begin
        tbl_rd <= issue;
        if (issue) begin
          remaining <= remaining - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      next_addr <= base;
      tbl_bank  <= bank;
    end else if (issue) begin
      next_addr <= next_addr + 1'b1;
    end
    if (issue) begin
      tbl_addr <= next_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch FIFO
  // ---------------------------------------------------------------------------
  jcs_fifo #(
      .WIDTH(CAR_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .push     (arrive_pipe[1]),
      .push_data(tbl_data),
      .full     (fifo_full),
      .pop      (pop),
      .pop_data (head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign head_valid = !fifo_empty;
  assign pending    = (remaining != '0) || tbl_rd || (arrive_pipe != '0);

endmodule
