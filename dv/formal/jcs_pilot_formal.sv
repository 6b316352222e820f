// =============================================================================
// jcs_pilot_formal.sv : carrier order through the pilot unit proof
// =============================================================================
module jcs_pilot_formal
  import jcs_pkg::*;
#(
    parameter int LATENCY = 21
) (
    input logic clk,
    input logic rst_n
);

  // Every input of the interfaces is left undriven and made free by the script
  jcs_cfg_if  cfg ();
  jcs_ctl_if  ctl ();
  jcs_car_if  car ();
  jcs_car_if  rot ();
  jcs_cplx_if prof ();
  jcs_err_if  err ();
  jcs_stat_if stat ();

  jcs_pilot #(
      .BRANCHES(1)
  ) u_pilot (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ctl  (ctl),
      .car  (car),
      .rot  (rot),
      .prof (prof),
      .err  (err),
      .stat (stat)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference: carriers taken from the first start of symbol on, delayed
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic             sos;
    logic             eos;
    logic [CAR_W-1:0] index;
  } beat_t;

  logic  in_symbol;
  logic  take;
  beat_t pipe     [LATENCY];

  assign take = car.valid && (car.sos || in_symbol);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.restart) begin
      in_symbol <= 1'b0;
      for (int k = 0; k < LATENCY; k++) begin
        pipe[k].valid <= 1'b0;
      end
    end else begin
      if (take) begin
        in_symbol <= !car.eos;
      end
      pipe[0] <= '{valid: take, sos: car.sos, eos: car.eos, index: car.index};
      for (int k = 1; k < LATENCY; k++) begin
        pipe[k] <= pipe[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // Inductive strengthening: both follow the same symbol framing
      assert (in_symbol == u_pilot.in_symbol);

      // Every carrier taken leaves once, in order, with its index and framing
      assert (rot.valid == pipe[LATENCY-1].valid);
      if (rot.valid) begin
        assert (rot.index == pipe[LATENCY-1].index);
        assert (rot.sos == pipe[LATENCY-1].sos);
        assert (rot.eos == pipe[LATENCY-1].eos);
      end
    end
  end

endmodule
