// =============================================================================
// jcs_ofdm.sv : ISDB-T synchronization and equalization front end
// =============================================================================
module jcs_ofdm
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic clk,
    input logic rst_n,

    // ADC, one entry per branch
    input logic [BRANCHES-1:0][ADC_W-1:0] adc_data,
    input logic [BRANCHES-1:0]            adc_valid,

    // AXI4-Stream master
    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TUSER_W-1:0] m_axis_tuser,
    output logic               m_axis_tlast,
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,

    // APB4 slave
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [  PADDR_W-1:0] paddr,
    input  logic [  PDATA_W-1:0] pwdata,
    input  logic [PDATA_W/8-1:0] pstrb,
    output logic [  PDATA_W-1:0] prdata,
    output logic                 pready,
    output logic                 pslverr,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  jcs_fs_if fs_bus[BRANCHES] ();
  jcs_win_if win_bus ();
  jcs_car_if car_bus ();
  jcs_car_if rot_bus ();
  jcs_cplx_if grid_bus ();
  jcs_cplx_if prof_bus ();
  jcs_sync_if sync_bus ();
  jcs_acq_if acq_bus ();
  jcs_ctl_if ctl_bus ();
  jcs_err_if err_bus ();
  jcs_cfg_if cfg_bus ();
  jcs_stat_if stat_bus ();

  // ---------------------------------------------------------------------------
  // Down-converters
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    jcs_ddc #(
        .BRANCH(b)
    ) u_ddc (
        .clk      (clk),
        .rst_n    (rst_n),
        .adc_data (adc_data[b]),
        .adc_valid(adc_valid[b]),
        .cfg      (cfg_bus),
        .ctl      (ctl_bus),
        .sync     (sync_bus),
        .fs       (fs_bus[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Acquisition and window generator
  // ---------------------------------------------------------------------------
  jcs_acq #(
      .BRANCHES(BRANCHES)
  ) u_acq (
      .clk  (clk),
      .rst_n(rst_n),
      .fs   (fs_bus),
      .cfg  (cfg_bus),
      .ctl  (ctl_bus),
      .acq  (acq_bus),
      .sync (sync_bus),
      .win  (win_bus),
      .stat (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Shared FFT
  // ---------------------------------------------------------------------------
  jcs_fft #(
      .BRANCHES(BRANCHES)
  ) u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .win  (win_bus),
      .car  (car_bus),
      .grid (grid_bus),
      .prof (prof_bus),
      .stat (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Pilot measurements and rotator
  // ---------------------------------------------------------------------------
  jcs_pilot #(
      .BRANCHES(BRANCHES)
  ) u_pilot (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .ctl  (ctl_bus),
      .car  (car_bus),
      .rot  (rot_bus),
      .prof (prof_bus),
      .err  (err_bus),
      .stat (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Loops and synchronization state
  // ---------------------------------------------------------------------------
  jcs_loop u_loop (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .acq  (acq_bus),
      .sync (sync_bus),
      .err  (err_bus),
      .ctl  (ctl_bus),
      .stat (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Equalizer and output stream
  // ---------------------------------------------------------------------------
  jcs_eq #(
      .BRANCHES(BRANCHES)
  ) u_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .ctl          (ctl_bus),
      .rot          (rot_bus),
      .grid         (grid_bus),
      .stat         (stat_bus),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  jcs_csr u_csr (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus),
      .sync   (sync_bus),
      .stat   (stat_bus)
  );

endmodule
