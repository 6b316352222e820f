// =============================================================================
// jcs_ram_map_tb.sv : macro tiling against the flip-flop RAM
// =============================================================================
module jcs_ram_map_tb;

  localparam int CYCLES = 200000;
  localparam int CASES = 5;
  localparam int DEPTHS[CASES] = '{8192, 2048, 448, 5617, 3000};
  localparam int WIDTHS[CASES] = '{32, 36, 13, 80, 40};

  logic clk;
  int   reads [CASES];
  int   errors[CASES];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar g = 0; g < CASES; g++) begin : g_case
    jcs_ram_map_case #(
        .DEPTH (DEPTHS[g]),
        .WIDTH (WIDTHS[g]),
        .CYCLES(CYCLES)
    ) u_case (
        .clk   (clk),
        .reads (reads[g]),
        .errors(errors[g])
    );
  end

  initial begin
    int total_reads;
    int total_errors;
    repeat (CYCLES + 20) @(posedge clk);
    total_reads  = 0;
    total_errors = 0;
    for (int g = 0; g < CASES; g++) begin
      total_reads += reads[g];
      total_errors += errors[g];
    end
    if (total_errors == 0 && total_reads > 0) begin
      $display("TEST PASSED: %0d reads compared", total_reads);
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d reads", total_errors, total_reads);
    end
    $finish;
  end

endmodule
