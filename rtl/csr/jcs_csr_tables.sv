// =============================================================================
// jcs_csr_tables.sv : continual-pilot table banks and refresh
// =============================================================================
module jcs_csr_tables
  import jcs_pkg::*;
#(
    parameter int WORDS = CP_BANK_WORDS
) (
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
    output logic                 access_done,
    output logic [    CAR_W-1:0] access_rdata,

    // Pilot unit read port
    input  logic                 tbl_rd,
    input  logic [   BANK_W-1:0] tbl_bank,
    input  logic [CP_ADDR_W-1:0] tbl_addr,
    output logic [    CAR_W-1:0] tbl_data
);

  // ---------------------------------------------------------------------------
  // Packed word: bank b in bits 13 b + 12 .. 13 b
  // ---------------------------------------------------------------------------
  localparam int WORD_W = NUM_BANKS * CAR_W;
  localparam logic [CP_ADDR_W-1:0] LAST_WORD = CP_ADDR_W'(WORDS - 1);
  localparam int RAM_ADDR_W = $clog2(WORDS);

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_READ,
    OP_CAPTURE,
    OP_WRITE
  } op_phase_e;

  function automatic logic [CAR_W-1:0] lane(logic [WORD_W-1:0] word, logic [BANK_W-1:0] bank);
    logic [CAR_W-1:0] value;
    value = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank == BANK_W'(b)) begin
        value = word[b*CAR_W+:CAR_W];
      end
    end
    return value;
  endfunction

  logic                      ram_en;
  logic                      ram_we;
  logic      [CP_ADDR_W-1:0] ram_addr;
  logic      [   WORD_W-1:0] ram_wdata;
  logic      [   WORD_W-1:0] ram_rdata;

  logic                      clear_run;
  logic      [CP_ADDR_W-1:0] clear_addr;

  op_phase_e                 phase;
  logic                      op_copy;
  logic                      op_write;
  logic      [CP_ADDR_W-1:0] op_addr;
  logic      [    CAR_W-1:0] op_wdata;
  logic      [   WORD_W-1:0] word_q;
  logic      [   WORD_W-1:0] merged;
  logic      [    CAR_W-1:0] lane_new;
  logic                      port_free;

  logic      [   BANK_W-1:0] pilot_bank_q;
  logic                      pilot_read_q;

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // RAM contents survive reset, so every word is zeroed before the first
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

  // ---------------------------------------------------------------------------
  // Read-modify-write engine
  // ---------------------------------------------------------------------------
  // The macro has no write mask, so a refresh word or an APB write reads the
  // packed word, replaces the shadow lane and writes it back. Pilot reads take
  // the port whenever they come and the engine holds its phase meanwhile. No
  // other writer runs between the read and the write of one word.
  assign port_free    = !tbl_rd;
  assign busy         = clear_run || (phase != OP_IDLE);
  assign access_grant = access_req && !busy && !land;

  assign lane_new     = op_copy ? lane(word_q, bank_active) : op_wdata;

  always_comb begin
    merged = word_q;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_shadow == BANK_W'(b)) begin
        merged[b*CAR_W+:CAR_W] = lane_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase    <= OP_IDLE;
      op_copy  <= 1'b0;
      op_write <= 1'b0;
      op_addr  <= '0;
    end else begin
      unique case (phase)
        OP_IDLE: begin
          if (land) begin
            phase    <= OP_READ;
            op_copy  <= 1'b1;
            op_write <= 1'b1;
            op_addr  <= '0;
          end else if (access_grant && (!access_write || access_full)) begin
            phase    <= OP_READ;
            op_copy  <= 1'b0;
            op_write <= access_write;
            op_addr  <= access_addr;
          end
        end
        OP_READ: begin
          if (port_free) begin
            phase <= OP_CAPTURE;
          end
        end
        OP_CAPTURE: begin
          phase <= op_write ? OP_WRITE : OP_IDLE;
        end
        default: begin
          if (port_free) begin
            if (op_copy && (op_addr != LAST_WORD)) begin
              phase   <= OP_READ;
              op_addr <= op_addr + 1'b1;
            end else begin
              phase   <= OP_IDLE;
              op_copy <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (access_grant) begin
      op_wdata <= access_wdata;
    end
    if (phase == OP_CAPTURE) begin
      word_q <= ram_rdata;
    end
  end

  // A table write is posted. It completes in its grant cycle, and busy holds
  // the next access and every commit decision until the word is written.
  assign access_done  = (access_grant && access_write) || ((phase == OP_CAPTURE) && !op_write);
  assign access_rdata = lane(ram_rdata, bank_shadow);

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = tbl_addr;
    ram_wdata = merged;
    if (clear_run) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_addr;
      ram_wdata = '0;
    end else if (tbl_rd) begin
      ram_en = 1'b1;
    end else if (phase == OP_READ) begin
      ram_en   = 1'b1;
      ram_addr = op_addr;
    end else if (phase == OP_WRITE) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = op_addr;
    end
  end

  jcs_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[RAM_ADDR_W-1:0]),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Pilot read data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_read_q <= 1'b0;
      tbl_data     <= '0;
    end else begin
      pilot_read_q <= tbl_rd && !clear_run;
      if (pilot_read_q) begin
        tbl_data <= lane(ram_rdata, pilot_bank_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    pilot_bank_q <= tbl_bank;
  end

endmodule
