// =============================================================================
// jcs_csr_tables.sv : continual-pilot table banks and refresh
// =============================================================================
module jcs_csr_tables
  import jcs_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              land,
    input  logic [BANK_W-1:0] bank_active,
    input  logic [BANK_W-1:0] bank_shadow,
    output logic              busy,

    // APB access to the shadow bank
    input  logic                 access_req,
    input  logic                 access_write,
    input  logic                 access_full,
    input  logic [CP_ADDR_W-1:0] access_addr,
    input  logic [    CAR_W-1:0] access_wdata,
    output logic                 access_grant,
    output logic [    CAR_W-1:0] access_rdata,

    // Pilot unit read port
    input  logic                 tbl_rd,
    input  logic [   BANK_W-1:0] tbl_bank,
    input  logic [CP_ADDR_W-1:0] tbl_addr,
    output logic [    CAR_W-1:0] tbl_data
);

  localparam logic [CP_ADDR_W-1:0] LAST_WORD = CP_ADDR_W'(CP_BANK_WORDS - 1);

  logic [NUM_BANKS-1:0]                ram_en;
  logic [NUM_BANKS-1:0]                ram_we;
  logic [NUM_BANKS-1:0][CP_ADDR_W-1:0] ram_addr;
  logic [NUM_BANKS-1:0][    CAR_W-1:0] ram_wdata;
  logic [NUM_BANKS-1:0][    CAR_W-1:0] ram_rdata;

  logic                                clear_run;
  logic [CP_ADDR_W-1:0]                clear_addr;
  logic                                copy_run;
  logic [CP_ADDR_W-1:0]                copy_addr;
  logic                                copy_read_q;
  logic [CP_ADDR_W-1:0]                copy_read_addr_q;
  logic                                copy_write_q;
  logic [CP_ADDR_W-1:0]                copy_write_addr_q;
  logic [    CAR_W-1:0]                copy_data_q;

  logic [   BANK_W-1:0]                access_bank_q;
  logic [   BANK_W-1:0]                pilot_bank_q;
  logic                                pilot_read_q;

  function automatic logic [CAR_W-1:0] bank_word(logic [NUM_BANKS-1:0][CAR_W-1:0] words,
                                                 logic [BANK_W-1:0] bank);
    logic [CAR_W-1:0] word;
    word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank == BANK_W'(b)) begin
        word = words[b];
      end
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Clear after reset, copy after a landing
  // ---------------------------------------------------------------------------
  // RAM contents survive reset, so every bank is zeroed before the first
  // access to keep reads defined.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_run  <= 1'b1;
      clear_addr <= '0;
    end else if (clear_run) begin
      clear_run  <= (clear_addr != LAST_WORD);
      clear_addr <= clear_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_run     <= 1'b0;
      copy_addr    <= '0;
      copy_read_q  <= 1'b0;
      copy_write_q <= 1'b0;
    end else begin
      if (land) begin
        copy_run  <= 1'b1;
        copy_addr <= '0;
      end else if (copy_run) begin
        copy_run  <= (copy_addr != LAST_WORD);
        copy_addr <= copy_addr + 1'b1;
      end
      copy_read_q  <= copy_run;
      copy_write_q <= copy_read_q;
    end
  end

  always_ff @(posedge clk) begin
    copy_read_addr_q  <= copy_addr;
    copy_write_addr_q <= copy_read_addr_q;
    copy_data_q       <= bank_word(ram_rdata, bank_active);
  end

  assign busy         = clear_run || copy_run || copy_read_q || copy_write_q;
  assign access_grant = access_req && !busy && !land;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  // Pilot reads come last: they never address the shadow bank, nor the active
  // bank while it is being copied (asserted in the checker).
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ram_en[b]    = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = tbl_addr;
      ram_wdata[b] = '0;
      if (clear_run) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = clear_addr;
      end else if (copy_write_q && (bank_shadow == BANK_W'(b))) begin
        ram_en[b]    = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = copy_write_addr_q;
        ram_wdata[b] = copy_data_q;
      end else if (copy_run && (bank_active == BANK_W'(b))) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = copy_addr;
      end else if (access_grant && (bank_shadow == BANK_W'(b))) begin
        ram_en[b]    = !access_write || access_full;
        ram_we[b]    = access_write;
        ram_addr[b]  = access_addr;
        ram_wdata[b] = access_wdata;
      end else if (tbl_rd && (tbl_bank == BANK_W'(b))) begin
        ram_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    jcs_ram_sp #(
        .DEPTH(CP_BANK_WORDS),
        .WIDTH(CAR_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(ram_wdata[b]),
        .rdata(ram_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_read_q <= 1'b0;
      tbl_data     <= '0;
    end else begin
      pilot_read_q <= tbl_rd;
      if (pilot_read_q) begin
        tbl_data <= bank_word(ram_rdata, pilot_bank_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    pilot_bank_q <= tbl_bank;
    if (access_grant) begin
      access_bank_q <= bank_shadow;
    end
  end

  assign access_rdata = bank_word(ram_rdata, access_bank_q);

endmodule
