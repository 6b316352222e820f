// =============================================================================
// jcs_fft_account_chk.sv : window accounting of the whole FFT
// =============================================================================
module jcs_fft_account_chk #(
    parameter int BRANCHES = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       win_taken,
    input logic       overrun,
    input logic       aborted,
    input logic [3:0] collector_held,
    input logic [3:0] state,
    input logic       profile,
    input logic       carrier_zero,
    input logic [4:0] first_flight,
    input logic [4:0] last_flight,
    input logic       sos,
    input logic       eos
);

  // Engine states, as encoded in jcs_fft_ctrl
  localparam logic [3:0] ST_CLAIM = 4'd1;
  localparam logic [3:0] ST_STAGE = 4'd2;
  localparam logic [3:0] ST_DRAIN = 4'd3;
  localparam logic [3:0] ST_READ = 4'd4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || restart);

  // Variant S: every window taken leaves as one output symbol, one counted
  // overrun or, cut short by an abort, nothing
  if (BRANCHES == 1) begin : g_account
    logic       symbol_job;
    logic       first_due;
    logic [3:0] held;
    logic [3:0] held_first;
    logic [3:0] last_count;
    logic [3:0] first_count;

    assign symbol_job = !profile && (state == ST_CLAIM || state == ST_STAGE
                                     || state == ST_DRAIN || state == ST_READ);
    assign first_due = symbol_job && !(state == ST_READ && !carrier_zero);

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        held       <= '0;
        held_first <= '0;
      end else begin
        held <= held + 4'(win_taken) - 4'(overrun) - 4'(aborted) - 4'(eos);
        held_first <= held_first + 4'(win_taken) - 4'(overrun) - 4'(aborted) - 4'(sos);
      end
    end

    assign last_count  = 4'($countones({last_flight, eos}));
    assign first_count = 4'($countones({first_flight, sos}));

    a_symbol_accounted :
    assert property (held == collector_held + 4'(symbol_job) + last_count)
    else $error("jcs_fft: %0d windows held against the unit", held);

    a_symbol_started :
    assert property (held_first == collector_held + 4'(first_due) + first_count)
    else $error("jcs_fft: %0d symbols without a first carrier", held_first);
  end

endmodule

bind jcs_fft jcs_fft_account_chk #(
    .BRANCHES(BRANCHES)
) u_account_chk (
    .clk(clk),
    .rst_n(rst_n),
    .restart(restart),
    .win_taken(win.valid && win.first && win.branch == '0),
    .overrun(overrun),
    .aborted(u_collect.in_abort[0] && u_collect.col_state[0] == 2'd1),
    .collector_held(4'(u_collect.in_valid && u_collect.in_first)
                    + 4'(u_collect.col_state[0] == 2'd1) + 4'(u_collect.push) + 4'(overrun)
                    + 4'(u_collect.fifo_count)),
    .state(u_ctrl.state),
    .profile(u_ctrl.profile),
    .carrier_zero(u_ctrl.carrier == '0),
    .first_flight({
      u_datapath.meta[5].valid && u_datapath.meta[5].kind == 2'd1 && u_datapath.meta[5].first,
      u_datapath.meta[4].valid && u_datapath.meta[4].kind == 2'd1 && u_datapath.meta[4].first,
      u_datapath.meta[3].valid && u_datapath.meta[3].kind == 2'd1 && u_datapath.meta[3].first,
      u_datapath.meta[2].valid && u_datapath.meta[2].kind == 2'd1 && u_datapath.meta[2].first,
      op_valid && op_kind == 2'd1 && op_first
    }),
    .last_flight({
      u_datapath.meta[5].valid && u_datapath.meta[5].kind == 2'd1 && u_datapath.meta[5].last,
      u_datapath.meta[4].valid && u_datapath.meta[4].kind == 2'd1 && u_datapath.meta[4].last,
      u_datapath.meta[3].valid && u_datapath.meta[3].kind == 2'd1 && u_datapath.meta[3].last,
      u_datapath.meta[2].valid && u_datapath.meta[2].kind == 2'd1 && u_datapath.meta[2].last,
      op_valid && op_kind == 2'd1 && op_last
    }),
    .sos(car.sos),
    .eos(car.eos)
);
