// =============================================================================
// jcs_timing_mon.sv : window start instants from the Farrow position
// =============================================================================
module jcs_timing_mon
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                restart,
    input logic        [BRANCHES-1:0]          adc_valid,
    input logic        [BRANCHES-1:0][   31:0] adc_next,
    input logic        [BRANCHES-1:0]          farrow_in_valid,
    input logic        [BRANCHES-1:0]          farrow_out_valid,
    input logic        [BRANCHES-1:0][   15:0] farrow_mu,
    input logic signed [BRANCHES-1:0][   15:0] farrow_i,
    input logic signed [BRANCHES-1:0][   15:0] farrow_q,
    input logic                                win_valid,
    input logic                                win_first,
    input logic        [BRANCH_W-1:0]          win_branch,
    input desc_t                               win_desc,
    input sync_state_e                         state,
    input logic signed [  TERR_W-1:0]          guard_offset
);

  // ---------------------------------------------------------------------------
  // Constants of the down-converter specification
  // ---------------------------------------------------------------------------
  // Position P (2 Fs samples) stands for ADC sample 4 P + 55 of the run, and
  // output k is triggered by input n_k + 2.
  localparam real ADC_PER_INPUT = 4.0;
  localparam real ADC_OFFSET = 55.0;
  localparam int TRIGGER_LEAD = 2;
  localparam real MU_SCALE = 65536.0;
  localparam real STEP_LOW = 1.45;
  localparam real STEP_HIGH = 2.55;

  int unsigned errors;
  int unsigned outputs;
  int          fd;
  int          sample_fd;
  int          sample_count;

  // ---------------------------------------------------------------------------
  // Per-branch position record
  // ---------------------------------------------------------------------------
  longint      file_index [BRANCHES];
  longint      run_start    [BRANCHES];
  bit          run_armed    [BRANCHES];
  longint      inputs       [BRANCHES];
  real         position     [BRANCHES];
  bit          have_position[BRANCHES];

  initial begin
    errors    = 0;
    outputs   = 0;
    fd        = 0;
    sample_fd = 0;
    for (int b = 0; b < BRANCHES; b++) begin
      file_index[b]  = 0;
      run_start[b]     = 0;
      run_armed[b]     = 1'b1;
      inputs[b]        = 0;
      have_position[b] = 1'b0;
    end
    begin
      string path;
      if ($value$plusargs("timingdump=%s", path)) begin
        fd = $fopen(path, "w");
        if (fd == 0) $fatal(1, "timing: cannot write %s", path);
      end
      if (!$value$plusargs("sampledump_count=%d", sample_count)) sample_count = 0;
      if (sample_count > 0 && $value$plusargs("sampledump=%s", path)) begin
        sample_fd = $fopen(path, "w");
        if (sample_fd == 0) $fatal(1, "timing: cannot write %s", path);
      end
    end
  end

  // Samples are numbered by their place in the ADC file, because the truth is
  // indexed by the file. The model advances its index with each strobe, and
  // the run starts at the first strobe accepted after reset or restart.
  always @(posedge clk) begin
    real next;
    for (int b = 0; b < BRANCHES; b++) begin
      if (!rst_n || restart) begin
        run_armed[b]     = 1'b1;
        inputs[b]        = 0;
        have_position[b] = 1'b0;
      end
      if (adc_valid[b]) begin
        file_index[b] = longint'(adc_next[b]) - 1;
        if (rst_n && run_armed[b]) begin
          run_start[b] = file_index[b];
          run_armed[b] = 1'b0;
          $display("timing: branch %0d run starts at ADC sample %0d", b, run_start[b]);
        end
      end

      // Restart discards the sample in flight, so it is not counted.
      if (rst_n && !restart && farrow_in_valid[b]) inputs[b]++;

      if (rst_n && !restart && farrow_out_valid[b]) begin
        next = real'(inputs[b] - 1 - TRIGGER_LEAD) + real'(farrow_mu[b]) / MU_SCALE;
        if (have_position[b] && (next - position[b] < STEP_LOW || next - position[b] > STEP_HIGH))
        begin
          errors++;
          $error("timing: branch %0d position moved from %.5f to %.5f", b, position[b], next);
        end
        position[b]      = next;
        have_position[b] = 1'b1;
        outputs++;

        // Branch 0 samples with their instants, to check the instant rule
        if (b == 0 && sample_fd != 0 && sample_count > 0) begin
          $fdisplay(sample_fd, "%.5f %0d %0d",
                    real'(run_start[b]) + ADC_OFFSET + ADC_PER_INPUT * next,
                    int'(farrow_i[b]), int'(farrow_q[b]));
          sample_count--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window start record
  // ---------------------------------------------------------------------------
  function automatic int lowest(logic [MAX_BRANCHES-1:0] set);
    for (int b = 0; b < MAX_BRANCHES; b++) if (set[b]) return b;
    return 0;
  endfunction

  always @(posedge clk) begin
    int  b;
    real start;
    if (rst_n && win_valid && win_first && int'(win_branch) == lowest(win_desc.branches)) begin
      b = int'(win_branch);
      if (b >= BRANCHES || !have_position[b]) begin
        errors++;
        $error("timing: window %0d starts without a Farrow position", win_desc.symbol);
      end else begin
        start = real'(run_start[b]) + ADC_OFFSET + ADC_PER_INPUT * position[b];
        if (fd != 0)
          $fdisplay(fd, "%0d %0d %.5f %0d %0d", int'(win_desc.symbol), int'(state), start,
                    int'(guard_offset), b);
      end
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
    if (sample_fd != 0) $fclose(sample_fd);
  end

endmodule
