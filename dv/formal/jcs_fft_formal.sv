// =============================================================================
// jcs_fft_formal.sv : whole FFT window accounting proof
// =============================================================================
module jcs_fft_formal
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int BRANCHES = 1;
  localparam int NUM_BUF = 3;

  // Every interface input is left undriven and made free by the script
  jcs_cfg_if cfg ();
  jcs_win_if win ();
  jcs_car_if car ();
  jcs_cplx_if grid ();
  jcs_cplx_if prof ();
  jcs_stat_if stat ();

  jcs_fft #(
      .BRANCHES(BRANCHES)
  ) u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .win  (win),
      .car  (car),
      .grid (grid),
      .prof (prof),
      .stat (stat)
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, one branch, framed windows that an abort may
  // end early
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic restart;
  logic window_open;

  assign restart = cfg.restart;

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
  end

  // ---------------------------------------------------------------------------
  // Names inside the unit
  // ---------------------------------------------------------------------------
  logic [1:0] owner        [NUM_BUF];
  logic [3:0] state;
  logic       profile;
  logic [1:0] src;
  logic [1:0] dst;
  logic [1:0] input_buf;
  logic [1:0] res_buf;
  logic [1:0] load_buf;
  logic       claim_grant;
  logic [1:0] claim_buf;
  logic [2:0] release_mask;

  always_comb begin
    for (int u = 0; u < NUM_BUF; u++) begin
      owner[u] = u_fft.owner[u];
    end
  end

  assign state        = u_fft.u_ctrl.state;
  assign profile      = u_fft.u_ctrl.profile;
  assign src          = u_fft.u_ctrl.src;
  assign dst          = u_fft.u_ctrl.dst;
  assign input_buf    = u_fft.u_ctrl.input_buf[0];
  assign res_buf      = u_fft.u_ctrl.res_buf[0];
  assign load_buf     = u_fft.u_ctrl.load_buf;
  assign claim_grant  = u_fft.claim_grant;
  assign claim_buf    = u_fft.claim_buf;
  assign release_mask = u_fft.release_mask;

  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_CLAIM = 4'd1;
  localparam logic [3:0] S_STAGE = 4'd2;
  localparam logic [3:0] S_DRAIN = 4'd3;
  localparam logic [3:0] S_READ = 4'd4;
  localparam logic [3:0] S_READ_END = 4'd5;
  localparam logic [3:0] S_LOAD_CLAIM = 4'd6;
  localparam logic [3:0] S_LOAD = 4'd7;
  localparam logic [3:0] S_PROF = 4'd8;
  localparam logic [3:0] S_PROF_END = 4'd9;

  // ---------------------------------------------------------------------------
  // Carrier beats with a first or last flag on their way to the output
  // ---------------------------------------------------------------------------
  logic [2:0] first_flight;
  logic [2:0] last_flight;
  logic       symbol_job;

  always_comb begin
    first_flight = 3'(u_fft.op_valid && u_fft.op_kind == OP_CAR && u_fft.op_first) + 3'(car.sos);
    last_flight  = 3'(u_fft.op_valid && u_fft.op_kind == OP_CAR && u_fft.op_last) + 3'(car.eos);
    for (int s = 2; s <= 5; s++) begin
      first_flight += 3'(u_fft.u_datapath.meta[s].valid && u_fft.u_datapath.meta[s].kind == OP_CAR
                         && u_fft.u_datapath.meta[s].first);
      last_flight += 3'(u_fft.u_datapath.meta[s].valid && u_fft.u_datapath.meta[s].kind == OP_CAR
                        && u_fft.u_datapath.meta[s].last);
    end
  end

  assign symbol_job = !profile && (state == S_CLAIM || state == S_STAGE || state == S_DRAIN
                                   || state == S_READ);

  // ---------------------------------------------------------------------------
  // Windows taken against symbols out and counted drops
  // ---------------------------------------------------------------------------
  logic [3:0] held;
  logic [3:0] held_first;
  logic [3:0] collector_held;

  assign collector_held = 4'(u_fft.u_collect.in_valid && u_fft.u_collect.in_first)
                        + 4'(u_fft.u_collect.col_state[0] == 2'd1) + 4'(u_fft.u_collect.push)
                        + 4'(u_fft.overrun) + 4'(u_fft.u_collect.fifo_count);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      held       <= '0;
      held_first <= '0;
    end else begin
      held <= held + 4'(win.valid && win.first) - 4'(u_fft.overrun) - 4'(car.eos)
            - 4'(u_fft.u_collect.in_abort[0] && u_fft.u_collect.col_state[0] == 2'd1);
      held_first <= held_first + 4'(win.valid && win.first) - 4'(u_fft.overrun) - 4'(car.sos)
                  - 4'(u_fft.u_collect.in_abort[0] && u_fft.u_collect.col_state[0] == 2'd1);
    end
  end

  // Buffers the engine holds in each state, and the ones it is releasing
  function automatic logic engine_holds(int u);
    logic [1:0] buffer;
    buffer = 2'(u);
    return release_mask[u]
        || (state == S_CLAIM && (profile ? load_buf == buffer : input_buf == buffer))
        || ((state == S_CLAIM || state == S_LOAD_CLAIM) && claim_grant && claim_buf == buffer)
        || (state == S_LOAD && load_buf == buffer)
        || ((state == S_STAGE || state == S_DRAIN) && (src == buffer || dst == buffer))
        || ((state == S_READ || state == S_READ_END || state == S_PROF || state == S_PROF_END)
            && res_buf == buffer);
  endfunction

  // Buffer and branch flag of the k-th queued job
  function automatic logic [1:0] ptr_add(logic [1:0] ptr, int k);
    return 2'((int'(ptr) + k) % NUM_BUF);
  endfunction

  function automatic logic [1:0] job_entry_buf(int k);
    return u_fft.u_collect.u_jobs.mem[ptr_add(u_fft.u_collect.u_jobs.rd_ptr, k)][1:0];
  endfunction

  function automatic logic job_entry_has(int k);
    return u_fft.u_collect.u_jobs.mem[ptr_add(u_fft.u_collect.u_jobs.rd_ptr, k)][2];
  endfunction

  logic [2:0] full_count;
  logic [2:0] collect_count;

  always_comb begin
    full_count    = '0;
    collect_count = '0;
    for (int u = 0; u < NUM_BUF; u++) begin
      full_count += 3'(owner[u] == OWN_FULL);
      collect_count += 3'(owner[u] == OWN_COLLECT);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // Every window taken leaves as one output symbol, one counted overrun
      // or, cut short by an abort, nothing
      assert (held == collector_held + 4'(symbol_job) + 4'(last_flight));
      assert (held_first == collector_held + 4'(symbol_job && !(state == S_READ
                                                                && u_fft.u_ctrl.carrier != '0))
                            + 4'(first_flight));

      // Inductive strengthening: engine flags in flight
      assert (last_flight == '0 || (state == S_READ_END && last_flight == 3'd1));
      assert (first_flight == '0 || ((state == S_READ && u_fft.u_ctrl.carrier != '0)
                                     || state == S_READ_END) && first_flight == 3'd1);
      assert (!(state == S_READ || state == S_READ_END) || !profile);
      assert (!(state == S_LOAD_CLAIM || state == S_LOAD || state == S_PROF
                || state == S_PROF_END) || profile);
      assert (state <= S_PROF_END);
      assert (u_fft.u_ctrl.mode != 2'd3);
      assert (u_fft.u_ctrl.branch == '0);
      assert (state == S_IDLE || profile || u_fft.u_ctrl.has[0]);
      assert (state != S_READ || u_fft.u_ctrl.carrier <= u_fft.u_ctrl.carrier_end);
      assert (!claim_grant || state == S_CLAIM || state == S_LOAD_CLAIM);

      // Inductive strengthening: buffer ownership of the engine
      for (int u = 0; u < NUM_BUF; u++) begin
        assert ((owner[u] == OWN_ENGINE) == engine_holds(u));
        if (release_mask[u]) begin
          assert (!((state == S_READ || state == S_READ_END || state == S_PROF
                     || state == S_PROF_END) && res_buf == 2'(u)));
          assert (!(state == S_CLAIM || state == S_LOAD_CLAIM || state == S_LOAD
                    || state == S_STAGE || state == S_DRAIN));
        end
      end
      assert (release_mask[2:0] != 3'b011 && release_mask[2:0] != 3'b101
              && release_mask[2:0] != 3'b110 && release_mask[2:0] != 3'b111);
      assert (!(state == S_STAGE || state == S_DRAIN) || (src != dst && src < 2'(NUM_BUF)
                                                          && dst < 2'(NUM_BUF)));
      assert (!(state == S_CLAIM && claim_grant) || claim_buf != (profile ? load_buf : input_buf));
      assert (!claim_grant || claim_buf < 2'(NUM_BUF));
      assert (!(state == S_CLAIM && !profile) || input_buf < 2'(NUM_BUF));
      assert (!(state == S_CLAIM || state == S_LOAD) || !profile || load_buf < 2'(NUM_BUF));
      assert (!(state == S_READ || state == S_READ_END || state == S_PROF
                || state == S_PROF_END) || res_buf < 2'(NUM_BUF));

      // Inductive strengthening: collector state against the window framing
      assert (u_fft.u_collect.col_state[0] != 2'd3);
      assert (u_fft.u_collect.col_state[0] != 2'd1
              || (u_fft.u_collect.group_open && !u_fft.u_collect.group_resolved[0]));
      assert (u_fft.u_collect.col_state[0] == 2'd1 || !u_fft.u_collect.group_open);
      assert (!u_fft.u_collect.group_open
              || (u_fft.u_collect.group_done == '0 && u_fft.u_collect.group_need[0]));
      assert (u_fft.u_collect.col_state[0] != 2'd1 || window_open
              || (u_fft.u_collect.in_valid && u_fft.u_collect.in_last)
              || u_fft.u_collect.in_abort[0]);
      assert (!(u_fft.u_collect.in_valid && u_fft.u_collect.in_first && !u_fft.u_collect.in_last)
              || window_open);
      assert (!(u_fft.u_collect.in_valid && !u_fft.u_collect.in_first) || window_open
              || u_fft.u_collect.in_last);
      assert (!(window_open && !(u_fft.u_collect.in_valid && u_fft.u_collect.in_first))
              || u_fft.u_collect.col_state[0] != 2'd0);

      assert (full_count == 3'(u_fft.u_collect.fifo_count) + 3'(u_fft.u_collect.push));
      assert (collect_count == 3'(u_fft.u_collect.col_state[0] == 2'd1));
      assert (u_fft.u_collect.col_state[0] != 2'd1
              || (u_fft.u_collect.col_owned[0] < 2'(NUM_BUF)
                  && owner[u_fft.u_collect.col_owned[0]] == OWN_COLLECT));
      assert (u_fft.u_collect.u_jobs.count <= 2'(NUM_BUF));
      for (int k = 0; k < NUM_BUF; k++) begin
        if (k < int'(u_fft.u_collect.u_jobs.count)) begin
          assert (job_entry_buf(
              k
          ) < 2'(NUM_BUF) && owner[job_entry_buf(
              k
          )] == OWN_FULL && job_entry_has(
              k
          ));
          for (int j = 0; j < k; j++) begin
            assert (job_entry_buf(j) != job_entry_buf(k));
          end
        end
      end
      assert (!u_fft.u_collect.push
              || (u_fft.u_collect.push_data[1:0] < 2'(NUM_BUF)
                  && owner[u_fft.u_collect.push_data[1:0]] == OWN_FULL
                  && u_fft.u_collect.push_data[2]));
      for (int k = 0; k < NUM_BUF; k++) begin
        if (u_fft.u_collect.push && k < int'(u_fft.u_collect.u_jobs.count)) begin
          assert (job_entry_buf(k) != u_fft.u_collect.push_data[1:0]);
        end
      end
      assert (u_fft.u_collect.u_jobs.wr_ptr == ptr_add(
          u_fft.u_collect.u_jobs.rd_ptr, int'(u_fft.u_collect.u_jobs.count)
      ));
      assert (u_fft.u_collect.u_jobs.rd_ptr < 2'(NUM_BUF)
              && u_fft.u_collect.u_jobs.wr_ptr < 2'(NUM_BUF));
      assert (!u_fft.u_collect.push || !u_fft.u_collect.fifo_full);
    end
  end

endmodule
