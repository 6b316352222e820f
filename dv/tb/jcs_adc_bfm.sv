// =============================================================================
// jcs_adc_bfm.sv : ADC model playing one branch's sample file
// =============================================================================
module jcs_adc_bfm
  import jcs_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tick,
    output logic [ADC_W-1:0] data,
    output logic             valid
);

  logic        [ADC_W-1:0] samples                                         [$];
  int unsigned             next;
  bit                      running;
  bit                      done;
  int                      muted;  // strobes still to suppress, -1 for all

  // ---------------------------------------------------------------------------
  // Control tasks
  // ---------------------------------------------------------------------------
  task automatic load(input string path);
    int          fd;
    int          count;
    logic [15:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "adc: cannot open %s", path);
    samples.delete();
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h\n", word);
      if (count == 1) samples.push_back(word[ADC_W-1:0]);
    end
    $fclose(fd);
    if (samples.size() == 0) $fatal(1, "adc: %s holds no samples", path);
    $display("adc: %0d samples from %s", samples.size(), path);
  endtask

  task automatic start();
    running = 1'b1;
  endtask

  // Samples keep advancing while muted, as a real converter would.
  task automatic mute(input int strobes);
    muted = strobes;
  endtask

  task automatic stop();
    done = 1'b1;
  endtask

  function automatic int unsigned position();
    return next;
  endfunction

  initial begin
    next    = 0;
    running = 1'b0;
    done    = 1'b0;
    muted   = 0;
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    valid <= 1'b0;
    if (running && !done && tick) begin
      if (next >= samples.size()) begin
        done <= 1'b1;
      end else begin
        data <= samples[next];
        next <= next + 1;
        if (muted == 0) begin
          valid <= 1'b1;
        end else if (muted > 0) begin
          muted <= muted - 1;
        end
      end
    end
  end

endmodule
