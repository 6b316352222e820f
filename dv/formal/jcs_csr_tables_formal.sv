// =============================================================================
// jcs_csr_tables_formal.sv : table bank engine proof harness
// =============================================================================
module jcs_csr_tables_formal
  import jcs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 land,
    input logic                 access_req,
    input logic                 access_write,
    input logic                 access_full,
    input logic [CP_ADDR_W-1:0] access_addr,
    input logic [    CAR_W-1:0] access_wdata,
    input logic                 tbl_rd,
    input logic [   BANK_W-1:0] tbl_bank,
    input logic [CP_ADDR_W-1:0] tbl_addr
);

  // Two words per bank instead of 448
  localparam int WORDS = 2;

  logic              busy;
  logic              access_grant;
  logic              access_done;
  logic [ CAR_W-1:0] access_rdata;
  logic [ CAR_W-1:0] tbl_data;
  logic [BANK_W-1:0] bank_active;
  logic [BANK_W-1:0] bank_shadow;
  logic [BANK_W-1:0] bank_retiring;

  jcs_csr_tables #(
      .WORDS(WORDS)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .land        (land),
      .bank_active (bank_active),
      .bank_shadow (bank_shadow),
      .busy        (busy),
      .access_req  (access_req),
      .access_write(access_write),
      .access_full (access_full),
      .access_addr (access_addr),
      .access_wdata(access_wdata),
      .access_grant(access_grant),
      .access_done (access_done),
      .access_rdata(access_rdata),
      .tbl_rd      (tbl_rd),
      .tbl_bank    (tbl_bank),
      .tbl_addr    (tbl_addr),
      .tbl_data    (tbl_data)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, requesters as jcs_csr and jcs_pilot behave
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic read_open;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (access_addr < CP_ADDR_W'(WORDS));
    assume (tbl_addr < CP_ADDR_W'(WORDS));
    assume (!land || !busy);
    assume (!access_req || !read_open);
    assume (!tbl_rd || ((tbl_bank != bank_shadow) && (tbl_bank < BANK_W'(NUM_BANKS))));
    assume (!tbl_rd || !u_tables.clear_run);
  end

  // ---------------------------------------------------------------------------
  // Reference contents of every bank and word
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][WORDS-1:0][CAR_W-1:0] expected;
  logic [    CAR_W-1:0]                       read_expected;
  logic [          1:0]                       pilot_pipe;
  logic [    CAR_W-1:0]                       pilot_expected_0;
  logic [    CAR_W-1:0]                       pilot_expected_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected      <= '0;
      bank_active   <= BANK_W'(0);
      bank_shadow   <= BANK_W'(1);
      bank_retiring <= BANK_W'(2);
      read_open     <= 1'b0;
      pilot_pipe    <= '0;
    end else begin
      if (land) begin
        for (int a = 0; a < WORDS; a++) begin
          expected[bank_retiring][a] <= expected[bank_shadow][a];
        end
        bank_active   <= bank_shadow;
        bank_shadow   <= bank_retiring;
        bank_retiring <= bank_active;
      end else if (access_grant && access_write && access_full) begin
        expected[bank_shadow][access_addr] <= access_wdata;
      end
      if (access_grant && !access_write) begin
        read_open     <= 1'b1;
        read_expected <= expected[bank_shadow][access_addr];
      end else if (access_done) begin
        read_open <= 1'b0;
      end
      pilot_pipe       <= {pilot_pipe[0], tbl_rd};
      pilot_expected_0 <= expected[tbl_bank][tbl_addr];
      pilot_expected_1 <= pilot_expected_0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // Every pilot read returns its bank's word, whatever the engine does
      assert (!pilot_pipe[1] || (tbl_data == pilot_expected_1));

      // Every APB read returns the shadow word as of its grant
      assert (!(access_done && read_open) || (access_rdata == read_expected));

      // A table access is never granted while the engine is busy or a
      // commit lands
      assert (!access_grant || (!busy && !land));
    end
  end

endmodule
