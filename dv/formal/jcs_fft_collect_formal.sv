// =============================================================================
// jcs_fft_collect_formal.sv : FFT window collection accounting proof
// =============================================================================
module jcs_fft_collect_formal
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       job_pop,
    input logic       claim_req,
    input logic [2:0] release_mask
);

  localparam int BRANCHES = 1;
  localparam int NUM_BUF = 3;
  localparam int BUF_W = 2;

  // Window inputs are left undriven and made free by the script
  jcs_win_if win ();

  logic                            col_en;
  logic [   BUF_W-1:0]             col_buf;
  logic [         1:0]             col_bank;
  logic [   ROW_W-1:0]             col_row;
  logic [  WORD_W-1:0]             col_data;
  logic                            job_valid;
  desc_t                           job_desc;
  logic [BRANCHES-1:0]             job_has;
  logic [BRANCHES-1:0][BUF_W-1:0]  job_buf;
  logic                            claim_grant;
  logic [   BUF_W-1:0]             claim_buf;
  logic [ NUM_BUF-1:0][      1:0]  owner;
  logic                            overrun;

  jcs_fft_collect #(
      .BRANCHES(BRANCHES)
  ) u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .win         (win),
      .col_en      (col_en),
      .col_buf     (col_buf),
      .col_bank    (col_bank),
      .col_row     (col_row),
      .col_data    (col_data),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_desc    (job_desc),
      .job_has     (job_has),
      .job_buf     (job_buf),
      .claim_req   (claim_req),
      .claim_grant (claim_grant),
      .claim_buf   (claim_buf),
      .release_mask(release_mask),
      .owner       (owner),
      .overrun     (overrun)
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, one branch, framed windows that an abort may
  // end early, and an
  // engine that pops only a waiting job and releases only its own buffers
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic window_open;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n || restart) begin
      window_open <= 1'b0;
    end else if ((win.valid && win.last) || win.abort[0]) begin
      window_open <= 1'b0;
    end else if (win.valid && win.first) begin
      window_open <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (win.abort[1] == 1'b0);
    if (win.abort[0]) begin
      assume (!win.valid);
    end
    assume (win.branch == '0);
    assume (win.desc.branches[0]);
    if (win.valid) begin
      assume (win.first ? !window_open : window_open);
    end
    if (job_pop) begin
      assume (job_valid);
    end
    for (int u = 0; u < NUM_BUF; u++) begin
      if (release_mask[u]) begin
        assume (owner[u] == OWN_ENGINE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows taken against jobs queued and overruns
  // ---------------------------------------------------------------------------
  logic [3:0] held;
  logic [2:0] full_count;
  logic [2:0] collect_count;

  always_comb begin
    full_count    = '0;
    collect_count = '0;
    for (int u = 0; u < NUM_BUF; u++) begin
      full_count    += 3'(owner[u] == OWN_FULL);
      collect_count += 3'(owner[u] == OWN_COLLECT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      held <= '0;
    end else begin
      held <= held + 4'(win.valid && win.first) - 4'(u_collect.push) - 4'(overrun)
            - 4'(u_collect.in_abort[0] && u_collect.col_state[0] == 2'd1);
    end
  end

  // Buffer and branch flag of the k-th queued job
  function automatic logic [1:0] ptr_add(logic [1:0] ptr, int k);
    return 2'((int'(ptr) + k) % NUM_BUF);
  endfunction

  function automatic logic [1:0] job_entry_buf(int k);
    return u_collect.u_jobs.mem[ptr_add(u_collect.u_jobs.rd_ptr, k)][1:0];
  endfunction

  function automatic logic job_entry_has(int k);
    return u_collect.u_jobs.mem[ptr_add(u_collect.u_jobs.rd_ptr, k)][2];
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // Every window taken becomes one job, one counted overrun or, cut short
      // by an abort, nothing, and at most the one being collected and the
      // one in the input stage are open
      assert (held == 4'(u_collect.in_valid && u_collect.in_first)
                      + 4'(u_collect.col_state[0] == 2'd1) + 4'(u_collect.push)
                      + 4'(overrun));
      assert (held <= 4'd2);

      // Inductive strengthening: collector state against the window framing
      assert (u_collect.col_state[0] != 2'd3);
      assert (u_collect.col_state[0] != 2'd1
              || (u_collect.group_open && !u_collect.group_resolved[0]));
      assert (u_collect.col_state[0] == 2'd1 || !u_collect.group_open);
      assert (!u_collect.group_open || (u_collect.group_done == '0 && u_collect.group_need[0]));
      assert (u_collect.col_state[0] != 2'd1 || window_open
              || (u_collect.in_valid && u_collect.in_last) || u_collect.in_abort[0]);
      assert (!(u_collect.in_valid && u_collect.in_first && !u_collect.in_last) || window_open);
      assert (!(u_collect.in_valid && !u_collect.in_first) || window_open
              || u_collect.in_last);
      assert (!(window_open && !(u_collect.in_valid && u_collect.in_first))
              || u_collect.col_state[0] != 2'd0);

      assert (full_count == 3'(u_collect.fifo_count) + 3'(u_collect.push));
      assert (collect_count == 3'(u_collect.col_state[0] == 2'd1));
      assert (u_collect.col_state[0] != 2'd1
              || (u_collect.col_owned[0] < 2'(NUM_BUF) && owner[u_collect.col_owned[0]] == OWN_COLLECT));
      assert (u_collect.u_jobs.count <= 2'(NUM_BUF));
      for (int k = 0; k < NUM_BUF; k++) begin
        if (k < int'(u_collect.u_jobs.count)) begin
          assert (job_entry_buf(k) < 2'(NUM_BUF) && owner[job_entry_buf(k)] == OWN_FULL
                  && job_entry_has(k));
          for (int j = 0; j < k; j++) begin
            assert (job_entry_buf(j) != job_entry_buf(k));
          end
        end
      end
      assert (!u_collect.push || (u_collect.push_data[1:0] < 2'(NUM_BUF)
                                  && owner[u_collect.push_data[1:0]] == OWN_FULL
                                  && u_collect.push_data[2]));
      for (int k = 0; k < NUM_BUF; k++) begin
        if (u_collect.push && k < int'(u_collect.u_jobs.count)) begin
          assert (job_entry_buf(k) != u_collect.push_data[1:0]);
        end
      end
      assert (u_collect.u_jobs.wr_ptr == ptr_add(u_collect.u_jobs.rd_ptr, int'(u_collect.u_jobs.count)));
      assert (u_collect.u_jobs.rd_ptr < 2'(NUM_BUF) && u_collect.u_jobs.wr_ptr < 2'(NUM_BUF));

      // The job queue never overflows
      assert (!u_collect.push || !u_collect.fifo_full);
    end
  end

endmodule
