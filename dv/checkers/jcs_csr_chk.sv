// =============================================================================
// jcs_csr_chk.sv : APB, commit and table-bank checks for jcs_csr
// =============================================================================
module jcs_csr_chk
  import jcs_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       psel,
  input logic                       penable,
  input logic                       pwrite,
  input logic       [  PADDR_W-1:0] paddr,
  input logic       [  PDATA_W-1:0] pwdata,
  input logic       [PDATA_W/8-1:0] pstrb,
  input logic                       pready,
  input logic                       pslverr,
  input logic                       irq,
  input logic       [          7:0] irq_raw,
  input logic       [          7:0] irq_enable,
  input logic                       boundary,
  input logic                       collecting,
  input logic                       land,
  input logic                       refuse,
  input logic                       request,
  input logic                       pending,
  input logic                       seq_restart,
  input logic       [          5:0] commit_error,
  input logic                       table_busy,
  input logic                       clearing,
  input logic       [   BANK_W-1:0] bank_shadow,
  input logic       [   BANK_W-1:0] bank_retiring,
  input jcs_cfg_t                   active,
  input pilot_cfg_t [NUM_BANKS-1:0] pilot,
  input logic                       cfg_land,
  input logic                       cfg_restart,
  input logic                       tbl_rd,
  input logic       [   BANK_W-1:0] tbl_bank,
  input logic       [CP_ADDR_W-1:0] tbl_addr,
  input logic       [    CAR_W-1:0] tbl_data,
  input logic                       access_grant,
  input logic                       access_write,
  input logic                       access_full,
  input logic       [CP_ADDR_W-1:0] access_addr,
  input logic       [    CAR_W-1:0] access_wdata,
  input logic                       access_done,
  input logic       [    CAR_W-1:0] access_rdata
);

  logic       live;
  pilot_cfg_t landed;

  // Checks that compare with the previous cycle start one cycle after reset
  always_ff @(posedge clk) begin
    live <= rst_n;
  end

  always_comb begin
    landed = pilot[0];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (active.bank == BANK_W'(b)) begin
        landed = pilot[b];
      end
    end
  end

  function automatic logic pilot_valid(pilot_cfg_t p);
    logic [6:0] s;
    logic [6:0] k;
    s = 7'(p.spacing);
    k = 7'(p.shift);
    return (p.shift >= 4'd3) && ((s == k) || (s == 2 * k) || (s == 3 * k) || (s == 4 * k)) &&
           (p.cp_len[0] <= 9'd64) && (p.cp_len[1] <= 9'd128) && (p.cp_len[2] <= 9'd256);
  endfunction

  function automatic logic delay_valid(logic [11:0][1:0] delay);
    logic valid;
    valid = 1'b1;
    for (int p = 0; p < 12; p++) begin
      valid &= (delay[p] != 2'd0);
    end
    return valid;
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // PREADY leaves a register, so in the cycle rst_n falls it can still
  // complete a transfer decoded before the reset.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else $error("jcs_csr: PREADY high after a reset edge");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("jcs_csr: PSLVERR without PREADY");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("jcs_csr: PREADY outside an access phase");

  a_master_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("jcs_csr: APB setup phase not followed by an access phase");

  a_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
    psel && penable && !pready |=> psel && $stable(
    {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("jcs_csr: APB transfer changed while waiting");

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------
  a_land_point :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> boundary || !collecting)
  else $error("jcs_csr: commit landed inside a window");

  // Cycles since the last boundary, and since the last boundary before the
  // previous landing, saturating at the drain interval
  localparam int DRAIN_CYCLES = (8192 + 2048) * 48;

  int since;
  int since_retired;

  always_ff @(posedge clk) begin
    if (!rst_n || seq_restart) begin
      since         <= DRAIN_CYCLES;
      since_retired <= DRAIN_CYCLES;
    end else begin
      if (boundary) begin
        since <= 1;
      end else if (since < DRAIN_CYCLES) begin
        since <= since + 1;
      end
      if (land && boundary) begin
        since_retired <= 1;
      end else if (land) begin
        since_retired <= (since < DRAIN_CYCLES) ? since + 1 : DRAIN_CYCLES;
      end else if (since_retired < DRAIN_CYCLES) begin
        since_retired <= since_retired + 1;
      end
    end
  end

  a_land_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    land && !boundary |-> since_retired == DRAIN_CYCLES)
  else $error("jcs_csr: commit landed without a boundary before the retiring bank drained");

  a_land_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(land && refuse))
  else $error("jcs_csr: commit landed and refused together");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) request |=> pending)
  else $error("jcs_csr: commit request not held pending");

  a_boundary_decides :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending && boundary && !table_busy |-> land || refuse)
  else $error("jcs_csr: pending commit not decided at a boundary");

  a_refuse_error :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |=> commit_error != '0)
  else $error("jcs_csr: refusal without an error status");

  a_land_error :
  assert property (@(posedge clk) disable iff (!rst_n) land |=> commit_error == '0)
  else $error("jcs_csr: error status kept after a landing");

  a_land_idle_tables :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> !table_busy)
  else $error("jcs_csr: commit landed during a table refresh");

  a_land_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_land |=> !cfg_land)
  else $error("jcs_csr: land longer than one cycle");

  a_land_generation :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
    cfg_land |-> active.generation == $past(
    active.generation
  ) + 1'b1)
  else $error("jcs_csr: generation did not advance by one");

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live) !cfg_land |-> $stable(active))
  else $error("jcs_csr: active configuration changed without a landing");

  a_active_pilot_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live) !cfg_land |-> $stable(landed))
  else $error("jcs_csr: active pilot bank changed without a landing");

  a_landed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_land |-> pilot_valid(landed))
  else $error("jcs_csr: an invalid pilot configuration landed");

  a_landed_delay :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_land |-> delay_valid(active.delay))
  else $error("jcs_csr: a zero model delay landed");

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_restart |=> !cfg_restart)
  else $error("jcs_csr: restart longer than one cycle");

  // ---------------------------------------------------------------------------
  // Table banks
  // ---------------------------------------------------------------------------
  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active.bank < BANK_W'(NUM_BANKS)) && (bank_shadow < BANK_W'(NUM_BANKS)) &&
    (bank_retiring < BANK_W'(NUM_BANKS)) && (active.bank != bank_shadow) &&
    (active.bank != bank_retiring) && (bank_shadow != bank_retiring))
  else $error("jcs_csr: bank roles are not a permutation");

  a_tbl_not_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_rd |-> (tbl_bank != bank_shadow) && (tbl_bank < BANK_W'(NUM_BANKS)))
  else $error("jcs_csr: table read of the shadow bank");

  a_tbl_no_clear_collision :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd |-> !clearing)
  else $error("jcs_csr: table read during the clear after reset");

  // Reference contents of the three banks, as the proof of the table engine
  // keeps them
  logic [CAR_W-1:0] table_model  [NUM_BANKS][CP_BANK_WORDS];
  logic [CAR_W-1:0] pilot_expected;
  logic [CAR_W-1:0] read_expected;
  logic             read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int a = 0; a < CP_BANK_WORDS; a++) begin
          table_model[b][a] <= '0;
        end
      end
      read_open <= 1'b0;
    end else begin
      if (land) begin
        for (int a = 0; a < CP_BANK_WORDS; a++) begin
          table_model[bank_retiring][a] <= table_model[bank_shadow][a];
        end
      end else if (access_grant && access_write && access_full) begin
        table_model[bank_shadow][access_addr] <= access_wdata;
      end
      if (access_grant && !access_write) begin
        read_open     <= 1'b1;
        read_expected <= table_model[bank_shadow][access_addr];
      end else if (access_done) begin
        read_open <= 1'b0;
      end
    end
  end

  assign pilot_expected = ((tbl_bank < BANK_W'(NUM_BANKS)) && (32'(tbl_addr) < CP_BANK_WORDS)) ?
                          table_model[tbl_bank][tbl_addr] : '0;

  a_tbl_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_rd ##1 rst_n [*2] |-> tbl_data == $past(pilot_expected, 2))
  else $error("jcs_csr: pilot read returned a word other than its bank's");

  a_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_done && read_open |-> access_rdata == read_expected)
  else $error("jcs_csr: table read returned a word other than the shadow's");

  a_table_grant :
  assert property (@(posedge clk) disable iff (!rst_n) access_grant |-> !table_busy && !land)
  else $error("jcs_csr: table access granted during a table job or a landing");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !live) irq == $past(
    |(irq_raw & irq_enable)
  ))
  else $error("jcs_csr: irq differs from the enabled raw bits");

endmodule

bind jcs_csr jcs_csr_chk u_csr_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .psel         (psel),
  .penable      (penable),
  .pwrite       (pwrite),
  .paddr        (paddr),
  .pwdata       (pwdata),
  .pstrb        (pstrb),
  .pready       (pready),
  .pslverr      (pslverr),
  .irq          (irq),
  .irq_raw      (irq_raw),
  .irq_enable   (irq_enable),
  .boundary     (sync.boundary),
  .collecting   (sync.collecting),
  .land         (land),
  .refuse       (refuse),
  .request      (commit_request),
  .pending      (pending),
  .seq_restart  (restart_q),
  .commit_error (commit_error),
  .table_busy   (table_busy),
  .clearing     (u_tables.clear_run),
  .bank_shadow  (bank_shadow),
  .bank_retiring(bank_retiring),
  .active       (active),
  .pilot        (pilot_bank),
  .cfg_land     (cfg.land),
  .cfg_restart  (cfg.restart),
  .tbl_rd       (cfg.tbl_rd),
  .tbl_bank     (cfg.tbl_bank),
  .tbl_addr     (cfg.tbl_addr),
  .tbl_data     (cfg.tbl_data),
  .access_grant (access_grant),
  .access_write (u_tables.access_write),
  .access_full  (u_tables.access_full),
  .access_addr  (u_tables.access_addr),
  .access_wdata (u_tables.access_wdata),
  .access_done  (access_done),
  .access_rdata (access_rdata)
);
