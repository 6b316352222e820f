// =============================================================================
// jcs_top_cover.sv : stream stalls and branch return
// =============================================================================
module jcs_top_cover
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tvalid,
    input logic                    tready,
    input logic [MAX_BRANCHES-1:0] branch_en,
    input logic [MAX_BRANCHES-1:0] branch_lost,
    input logic                    pass_written,
    input logic [MAX_BRANCHES-1:0] combined
);

  // Shortest symbol, mode 1 guard 1/32
  localparam int SYMBOL_CYCLES = 101_376;
  localparam int STALL_W = 20;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // TREADY stalls, measured when the beat is taken
  // ---------------------------------------------------------------------------
  logic [STALL_W-1:0] stall;

  always_ff @(posedge clk) begin
    if (!rst_n || !tvalid || tready) begin
      stall <= '0;
    end else if (stall != '1) begin
      stall <= stall + 1'b1;
    end
  end

  c_stall_1 :
  cover property (tvalid && tready && stall == STALL_W'(1));

  c_stall_2_to_63 :
  cover property (tvalid && tready && stall >= STALL_W'(2) && stall <= STALL_W'(63));

  c_stall_64_to_symbol :
  cover property (tvalid && tready && stall >= STALL_W'(64) && stall <= STALL_W'(SYMBOL_CYCLES));

  c_stall_over_symbol :
  cover property (tvalid && tready && stall > STALL_W'(SYMBOL_CYCLES));

  // ---------------------------------------------------------------------------
  // Variant D: each branch lost, enabled again and combined again
  // ---------------------------------------------------------------------------
  // The cover properties are written out per branch, because Verilator merges
  // the counters of a cover property in a generate loop over its iterations.
  if (BRANCHES > 1) begin : g_return
    logic [1:0] lost_seen;
    logic [1:0] enable_q;
    logic [1:0] enable_rose;
    logic [1:0] enabled_again;

    for (genvar b = 0; b < 2; b++) begin : g_branch
      assign enable_rose[b] = lost_seen[b] && branch_en[b] && !enable_q[b];

      always_ff @(posedge clk) begin
        enable_q[b] <= branch_en[b];
        if (!rst_n) begin
          lost_seen[b]     <= 1'b0;
          enabled_again[b] <= 1'b0;
        end else if (branch_lost[b]) begin
          lost_seen[b]     <= 1'b1;
          enabled_again[b] <= 1'b0;
        end else if (enable_rose[b]) begin
          enabled_again[b] <= 1'b1;
        end
      end
    end

    c_lost_b0 :
    cover property (branch_lost[0]);

    c_lost_b1 :
    cover property (branch_lost[1]);

    c_enabled_again_b0 :
    cover property (enable_rose[0]);

    c_enabled_again_b1 :
    cover property (enable_rose[1]);

    c_combined_again_b0 :
    cover property (enabled_again[0] && pass_written && combined[0]);

    c_combined_again_b1 :
    cover property (enabled_again[1] && pass_written && combined[1]);
  end

endmodule

bind jcs_ofdm jcs_top_cover #(
    .BRANCHES(BRANCHES)
) u_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .tvalid      (m_axis_tvalid),
    .tready      (m_axis_tready),
    .branch_en   (cfg_bus.cfg.branch_en),
    .branch_lost (stat_bus.ev_branch_lost),
    .pass_written(u_eq.accept && u_eq.write_pass),
    .combined    (u_eq.combine_branches)
);
