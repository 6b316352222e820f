// =============================================================================
// jcs_ddc.sv : down-converter of one branch, 8 Fs IF to Fs
// =============================================================================
module jcs_ddc
  import jcs_pkg::*;
  import jcs_ddc_coef_pkg::*;
#(
    parameter int BRANCH = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic           [ADC_W-1:0] adc_data,
    input logic                       adc_valid,
          jcs_cfg_if.unit             cfg,
          jcs_ctl_if.unit             ctl,
          jcs_sync_if.dst             sync,
          jcs_fs_if.src               fs
);

  localparam int DATA_W = SMP_W;
  localparam int FIR1_ACC_W = 38;
  localparam int FIR2_ACC_W = 38;

  // ---------------------------------------------------------------------------
  // Inputs and branch state
  // ---------------------------------------------------------------------------
  logic                    adc_strobe;
  logic signed [ADC_W-1:0] adc_sample;
  logic                    restart;
  logic                    enable;
  logic                    accept;
  logic                    active;
  logic                    lost;
  logic                    lost_pulse;
  logic                    timing_update;
  logic                    boundary_q;

  // jcs_loop registers its new rate and carrier correction at the boundary,
  // so both are taken one cycle later to act on the same symbol.
  assign restart       = cfg.restart;
  assign enable        = cfg.cfg.branch_en[BRANCH];
  assign timing_update = boundary_q || !sync.collecting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adc_strobe <= 1'b0;
      boundary_q <= 1'b0;
    end else begin
      adc_strobe <= adc_valid;
      boundary_q <= sync.boundary;
    end
  end

  always_ff @(posedge clk) begin
    if (adc_valid) begin
      adc_sample <= adc_data;
    end
  end

  jcs_ddc_monitor u_monitor (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .enable      (enable),
      .loss_strobes(cfg.cfg.loss_strobes),
      .strobe      (adc_strobe),
      .accept      (accept),
      .active      (active),
      .lost        (lost),
      .lost_pulse  (lost_pulse)
  );

  // ---------------------------------------------------------------------------
  // NCO and mixer
  // ---------------------------------------------------------------------------
  logic                     phase_valid;
  logic        [ NCO_W-1:0] phase;
  logic signed [ ADC_W-1:0] mix_sample;
  logic                     mix_valid;
  logic signed [DATA_W-1:0] mix_i;
  logic signed [DATA_W-1:0] mix_q;

  jcs_ddc_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .land       (cfg.land),
      .if_word    (cfg.cfg.if_word),
      .correction (ctl.nco_corr),
      .update     (timing_update),
      .sample     (accept),
      .phase_valid(phase_valid),
      .phase      (phase)
  );

  always_ff @(posedge clk) begin
    if (accept) begin
      mix_sample <= adc_sample;
    end
  end

  jcs_ddc_mixer #(
      .DATA_W(DATA_W)
  ) u_mixer (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .in_valid (phase_valid),
      .in_data  (mix_sample),
      .in_phase (phase),
      .out_valid(mix_valid),
      .out_i    (mix_i),
      .out_q    (mix_q)
  );

  // ---------------------------------------------------------------------------
  // Decimators
  // ---------------------------------------------------------------------------
  logic                     half_valid;
  logic signed [DATA_W-1:0] half_i;
  logic signed [DATA_W-1:0] half_q;
  logic                     quarter_valid;
  logic signed [DATA_W-1:0] quarter_i;
  logic signed [DATA_W-1:0] quarter_q;

  jcs_ddc_fir #(
      .TAPS     (FIR1_TAPS),
      .DATA_W   (DATA_W),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .ACC_W    (FIR1_ACC_W),
      .COEF     (FIR1_COEF)
  ) u_fir1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .in_valid (mix_valid),
      .in_i     (mix_i),
      .in_q     (mix_q),
      .out_valid(half_valid),
      .out_i    (half_i),
      .out_q    (half_q)
  );

  jcs_ddc_fir #(
      .TAPS     (FIR2_TAPS),
      .DATA_W   (DATA_W),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .ACC_W    (FIR2_ACC_W),
      .COEF     (FIR2_COEF)
  ) u_fir2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .in_valid (half_valid),
      .in_i     (half_i),
      .in_q     (half_q),
      .out_valid(quarter_valid),
      .out_i    (quarter_i),
      .out_q    (quarter_q)
  );

  // ---------------------------------------------------------------------------
  // Farrow resampler
  // ---------------------------------------------------------------------------
  logic                     sample_valid;
  logic signed [DATA_W-1:0] sample_i;
  logic signed [DATA_W-1:0] sample_q;

  jcs_ddc_farrow #(
      .DATA_W(DATA_W)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .rate_load(timing_update),
      .rate     (ctl.rate),
      .step_load(sync.boundary),
      .step     (sync.step_applied),
      .in_valid (quarter_valid),
      .in_i     (quarter_i),
      .in_q     (quarter_q),
      .out_valid(sample_valid),
      .out_i    (sample_i),
      .out_q    (sample_q)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fs.valid  <= 1'b0;
      fs.active <= 1'b0;
      fs.lost   <= 1'b0;
    end else begin
      fs.valid  <= sample_valid && enable && !lost && !restart;
      fs.active <= active && !lost;
      fs.lost   <= lost_pulse;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      fs.i <= sample_i;
      fs.q <= sample_q;
    end
  end

endmodule
