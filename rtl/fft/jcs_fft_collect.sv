// =============================================================================
// jcs_fft_collect.sv : window collection and buffer ownership
// =============================================================================
module jcs_fft_collect
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_BUF = 2 * BRANCHES + 1,
    localparam int BUF_W = $clog2(NUM_BUF),
    localparam int JOB_W = $bits(desc_t) + BRANCHES * (1 + BUF_W)
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Windows
    jcs_win_if.dst win,

    // Collector writes
    output logic              col_en,
    output logic [ BUF_W-1:0] col_buf,
    output logic [       1:0] col_bank,
    output logic [ ROW_W-1:0] col_row,
    output logic [WORD_W-1:0] col_data,

    // Transform jobs
    output logic                            job_valid,
    input  logic                            job_pop,
    output desc_t                           job_desc,
    output logic  [BRANCHES-1:0]            job_has,
    output logic  [BRANCHES-1:0][BUF_W-1:0] job_buf,

    // Engine buffers
    input  logic               claim_req,
    output logic               claim_grant,
    output logic [  BUF_W-1:0] claim_buf,
    input  logic [NUM_BUF-1:0] release_mask,

    output logic [NUM_BUF-1:0][1:0] owner,
    output logic                    overrun
);

  localparam logic [1:0] COL_IDLE = 2'd0;
  localparam logic [1:0] COL_BUSY = 2'd1;
  localparam logic [1:0] COL_SKIP = 2'd2;  // window refused, no free buffer

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                       in_valid;
  logic        [BRANCH_W-1:0] in_branch;
  logic        [   BIN_W-1:0] in_index;
  logic                       in_first;
  logic                       in_last;
  logic signed [   SMP_W-1:0] in_i;
  logic signed [   SMP_W-1:0] in_q;
  desc_t                      in_desc;
  logic        [BRANCHES-1:0] in_abort;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      in_valid <= 1'b0;
      in_abort <= '0;
    end else begin
      in_valid <= win.valid;
      in_abort <= win.abort[BRANCHES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (win.valid) begin
      in_branch <= win.branch;
      in_index  <= win.index;
      in_first  <= win.first;
      in_last   <= win.last;
      in_i      <= win.i;
      in_q      <= win.q;
    end
  end

  // The descriptor is also taken at an abort, which clears the branch in it
  always_ff @(posedge clk) begin
    if (win.valid || (win.abort[BRANCHES-1:0] != '0)) begin
      in_desc <= win.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Free buffer choice
  // ---------------------------------------------------------------------------
  // The collector takes the lowest free buffer and the engine the highest, so
  // the two meet only when one buffer is left, and the collector wins then.
  logic [NUM_BUF-1:0] free;
  logic               low_found;
  logic [  BUF_W-1:0] low_free;
  logic               high_found;
  logic [  BUF_W-1:0] high_free;

  always_comb begin
    low_found  = 1'b0;
    low_free   = '0;
    high_found = 1'b0;
    high_free  = '0;
    for (int u = 0; u < NUM_BUF; u++) begin
      free[u] = (owner[u] == OWN_FREE);
    end
    for (int u = NUM_BUF - 1; u >= 0; u--) begin
      if (free[u]) begin
        low_found = 1'b1;
        low_free  = BUF_W'(u);
      end
    end
    for (int u = 0; u < NUM_BUF; u++) begin
      if (free[u]) begin
        high_found = 1'b1;
        high_free  = BUF_W'(u);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Collection, grouping and ownership
  // ---------------------------------------------------------------------------
  logic  [         BRANCHES-1:0][      1:0] col_state;
  logic  [         BRANCHES-1:0][BUF_W-1:0] col_owned;
  logic                                     group_open;
  desc_t                                    group_desc;
  logic  [         BRANCHES-1:0]            group_need;
  logic  [         BRANCHES-1:0]            group_done;
  logic  [         BRANCHES-1:0]            group_resolved;
  logic  [         BRANCHES-1:0][BUF_W-1:0] group_buf;
  logic                                     push;
  logic  [            JOB_W-1:0]            push_data;

  logic                                     fifo_full;
  logic                                     fifo_empty;
  logic  [            JOB_W-1:0]            pop_data;
  logic  [$clog2(NUM_BUF+1)-1:0]            fifo_count;

  always_ff @(posedge clk) begin
    logic  [ NUM_BUF-1:0][      1:0] own;
    logic  [BRANCHES-1:0][      1:0] state;
    logic  [BRANCHES-1:0][BUF_W-1:0] owned;
    logic                            open;
    desc_t                           desc;
    logic  [BRANCHES-1:0]            need;
    logic  [BRANCHES-1:0]            done;
    logic  [BRANCHES-1:0]            resolved;
    logic  [BRANCHES-1:0][BUF_W-1:0] bufs;
    logic                            collector_takes;
    int                              b;

    if (!rst_n || restart) begin
      owner          <= '{default: OWN_FREE};
      col_state      <= '{default: COL_IDLE};
      col_owned      <= '0;
      group_open     <= 1'b0;
      group_desc     <= '0;
      group_need     <= '0;
      group_done     <= '0;
      group_resolved <= '0;
      group_buf      <= '0;
      push           <= 1'b0;
      push_data      <= '0;
      col_en         <= 1'b0;
      col_buf        <= '0;
      col_bank       <= '0;
      col_row        <= '0;
      col_data       <= '0;
      claim_grant    <= 1'b0;
      claim_buf      <= '0;
      overrun        <= 1'b0;
    end else begin
      own             = owner;
      state           = col_state;
      owned           = col_owned;
      open            = group_open;
      desc            = group_desc;
      need            = group_need;
      done            = group_done;
      resolved        = group_resolved;
      bufs            = group_buf;
      collector_takes = 1'b0;
      b               = int'(in_branch);
      push        <= 1'b0;
      col_en      <= 1'b0;
      overrun     <= 1'b0;
      claim_grant <= 1'b0;

      // Engine releases and takes its jobs
      for (int u = 0; u < NUM_BUF; u++) begin
        if (release_mask[u]) begin
          own[u] = OWN_FREE;
        end
      end
      if (job_pop && !fifo_empty) begin
        for (int n = 0; n < BRANCHES; n++) begin
          if (job_has[n]) begin
            own[job_buf[n]] = OWN_ENGINE;
          end
        end
      end

      // Aborted branches
      for (int n = 0; n < BRANCHES; n++) begin
        if (in_abort[n]) begin
          if (state[n] == COL_BUSY) begin
            own[owned[n]] = OWN_FREE;
          end
          state[n]    = COL_IDLE;
          resolved[n] = 1'b1;
        end
      end
      if (open && (in_abort != '0) && (in_desc.symbol == desc.symbol)) begin
        desc = in_desc;
      end

      // A new window of a branch already resolved closes the open group, and
      // the branches that never finished are dropped with their buffers.
      if (in_valid && in_first && b < BRANCHES && open && resolved[b]) begin
        for (int n = 0; n < BRANCHES; n++) begin
          if (!resolved[n]) begin
            if (state[n] == COL_BUSY) begin
              own[owned[n]] = OWN_FREE;
            end
            state[n]    = COL_IDLE;
            resolved[n] = 1'b1;
          end
        end
      end

      // Close a group whose branches are all resolved
      if (open && ((resolved | ~need) == '1)) begin
        open = 1'b0;
        if (done != '0) begin
          push      <= 1'b1;
          push_data <= {desc, done, bufs};
        end
      end

      // Samples
      if (in_valid && b < BRANCHES) begin
        if (in_first && state[b] != COL_BUSY) begin
          if (!open) begin
            open     = 1'b1;
            desc     = in_desc;
            need     = in_desc.branches[BRANCHES-1:0];
            done     = '0;
            resolved = '0;
          end
          need[b] = 1'b1;
          if (low_found && own[low_free] == OWN_FREE) begin
            own[low_free]   = OWN_COLLECT;
            owned[b]        = low_free;
            state[b]        = COL_BUSY;
            collector_takes = 1'b1;
          end else begin
            state[b]    = COL_SKIP;
            resolved[b] = 1'b1;
            overrun <= 1'b1;
          end
        end
        if (state[b] == COL_BUSY) begin
          col_en   <= 1'b1;
          col_buf  <= owned[b];
          col_bank <= bank_of(ADDR_W'(in_index));
          col_row  <= row_of(ADDR_W'(in_index));
          col_data <= {FFT_W'(in_q), FFT_W'(in_i)};
          if (in_last) begin
            own[owned[b]] = OWN_FULL;
            state[b]      = COL_IDLE;
            done[b]       = 1'b1;
            resolved[b]   = 1'b1;
            bufs[b]       = owned[b];
          end
        end
      end

      // Close again after a last sample
      if (open && ((resolved | ~need) == '1)) begin
        open = 1'b0;
        if (done != '0) begin
          push      <= 1'b1;
          push_data <= {desc, done, bufs};
        end
      end

      // Scratch buffer for the engine
      if (claim_req && !claim_grant && high_found && own[high_free] == OWN_FREE
          && !(collector_takes && low_free == high_free)) begin
        own[high_free] = OWN_ENGINE;
        claim_grant <= 1'b1;
        claim_buf   <= high_free;
      end

      owner          <= own;
      col_state      <= state;
      col_owned      <= owned;
      group_open     <= open;
      group_desc     <= desc;
      group_need     <= need;
      group_done     <= done;
      group_resolved <= resolved;
      group_buf      <= bufs;
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue, one entry per buffer so it never fills
  // ---------------------------------------------------------------------------
  jcs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_BUF)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (restart),
      .push     (push),
      .push_data(push_data),
      .full     (fifo_full),
      .pop      (job_pop),
      .pop_data (pop_data),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign job_valid                    = !fifo_empty;
  assign {job_desc, job_has, job_buf} = pop_data;

endmodule
