// =============================================================================
// jcs_fft_formal.sv : FFT window accounting proof
// =============================================================================
module jcs_fft_formal
  import jcs_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int BRANCHES = 1;
  localparam int NUM_BUF = 2 * BRANCHES + 1;

  // Every input of the interfaces is left undriven and made free by the script
  jcs_cfg_if  cfg ();
  jcs_win_if  win ();
  jcs_car_if  car ();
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
  // Windows as jcs_acq sends them: one branch, a first and a last beat per
  // window, no abort and no soft restart
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic window_open;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (win.valid && win.last) begin
      window_open <= 1'b0;
    end else if (win.valid && win.first) begin
      window_open <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!cfg.restart);
    assume (win.abort == '0);
    assume (win.branch == '0);
    assume (win.desc.mode != 2'd3);
    if (win.valid) begin
      assume (win.first == (win.index == '0));
      assume (win.first ? !window_open : window_open);
    end
  end

  // ---------------------------------------------------------------------------
  // Windows taken against symbols out and overruns
  // ---------------------------------------------------------------------------
  logic [3:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + 4'(win.valid && win.first) - 4'(car.valid && car.eos) - 4'(stat.ev_overrun);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // Never more symbols or drops than windows, and never more windows
      // held than buffers plus the two in the collector's input stages
      assert (held <= 4'(NUM_BUF + 2));
    end
  end

endmodule
