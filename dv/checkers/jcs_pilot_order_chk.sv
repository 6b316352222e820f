// =============================================================================
// jcs_pilot_order_chk.sv : carrier order through the pilot unit
// =============================================================================
module jcs_pilot_order_chk
  import jcs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             restart,
    input logic             car_valid,
    input logic             car_sos,
    input logic             car_eos,
    input logic [CAR_W-1:0] car_index,
    input logic             rot_valid,
    input logic             rot_sos,
    input logic             rot_eos,
    input logic [CAR_W-1:0] rot_index
);

  localparam int LATENCY = 21;

  typedef struct packed {
    logic             valid;
    logic             sos;
    logic             eos;
    logic [CAR_W-1:0] index;
  } beat_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Carriers taken from the first start of symbol on, delayed
  // ---------------------------------------------------------------------------
  logic  in_symbol;
  logic  take;
  beat_t pipe     [LATENCY];

  assign take = car_valid && (car_sos || in_symbol);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      in_symbol <= 1'b0;
      for (int k = 0; k < LATENCY; k++) begin
        pipe[k].valid <= 1'b0;
      end
    end else begin
      if (take) begin
        in_symbol <= !car_eos;
      end
      pipe[0] <= '{valid: take, sos: car_sos, eos: car_eos, index: car_index};
      for (int k = 1; k < LATENCY; k++) begin
        pipe[k] <= pipe[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  a_carrier_once :
  assert property (rot_valid == pipe[LATENCY-1].valid)
  else $error("jcs_pilot: carrier lost or added between car and rot");

  a_carrier_order :
  assert property (rot_valid |-> rot_index == pipe[LATENCY-1].index
                   && rot_sos == pipe[LATENCY-1].sos && rot_eos == pipe[LATENCY-1].eos)
  else $error("jcs_pilot: carrier %0d left out of order", rot_index);

endmodule

bind jcs_pilot jcs_pilot_order_chk u_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .restart  (cfg.restart),
    .car_valid(car.valid),
    .car_sos  (car.sos),
    .car_eos  (car.eos),
    .car_index(car.index),
    .rot_valid(rot.valid),
    .rot_sos  (rot.sos),
    .rot_eos  (rot.eos),
    .rot_index(rot.index)
);
