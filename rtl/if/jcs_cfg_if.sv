// =============================================================================
// jcs_cfg_if.sv : active configuration, pilot banks and table reads
// =============================================================================
interface jcs_cfg_if;
  import jcs_pkg::*;

  jcs_cfg_t                    cfg;                 // active bank
  pilot_cfg_t [NUM_BANKS-1:0]  pilot;               // indexed by desc_t.bank
  logic                        land;                // pulse, a commit landed this cycle
  logic                        restart;             // pulse, soft restart

  // Continual-pilot table read, data two cycles after the request
  logic                        tbl_rd;
  logic [BANK_W-1:0]           tbl_bank;
  logic [CP_ADDR_W-1:0]        tbl_addr;
  logic [CAR_W-1:0]            tbl_data;

  modport csr (
    output cfg,
    output pilot,
    output land,
    output restart,
    input  tbl_rd,
    input  tbl_bank,
    input  tbl_addr,
    output tbl_data
  );

  modport unit (
    input cfg,
    input pilot,
    input land,
    input restart
  );

  modport tbl (
    input  cfg,
    input  pilot,
    input  land,
    input  restart,
    output tbl_rd,
    output tbl_bank,
    output tbl_addr,
    input  tbl_data
  );
endinterface
