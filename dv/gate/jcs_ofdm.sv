// =============================================================================
// jcs_ofdm.sv : synthesized netlist in place of the RTL top
// =============================================================================
// The top-level testbench and its bound checker look at buses inside the RTL
// top. The netlist exports those nets as obs_ ports, and this module rebuilds
// the buses under their RTL names around it.
module jcs_ofdm
  import jcs_pkg::*;
#(
    parameter int BRANCHES = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [BRANCHES-1:0][ADC_W-1:0] adc_data,
    input logic [BRANCHES-1:0]            adc_valid,

    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TUSER_W-1:0] m_axis_tuser,
    output logic               m_axis_tlast,
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,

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
  // Buses of the RTL top
  // ---------------------------------------------------------------------------
  jcs_win_if win_bus ();
  jcs_car_if car_bus ();
  jcs_sync_if sync_bus ();
  jcs_acq_if acq_bus ();
  jcs_ctl_if ctl_bus ();
  jcs_err_if err_bus ();
  jcs_cfg_if cfg_bus ();
  jcs_stat_if stat_bus ();

  // ---------------------------------------------------------------------------
  // Observed nets
  // ---------------------------------------------------------------------------
  logic [   $bits(jcs_cfg_t)-1:0] obs_cfg_bus_cfg;
  logic                           obs_cfg_bus_restart;
  logic                           obs_cfg_bus_land;
  logic                           obs_win_bus_valid;
  logic                           obs_win_bus_first;
  logic                           obs_win_bus_last;
  logic [           BRANCH_W-1:0] obs_win_bus_branch;
  logic [      $bits(desc_t)-1:0] obs_win_bus_desc;
  logic [       MAX_BRANCHES-1:0] obs_win_bus_abort;
  logic                           obs_car_bus_valid;
  logic                           obs_car_bus_sos;
  logic [           BRANCH_W-1:0] obs_car_bus_branch;
  logic [              CAR_W-1:0] obs_car_bus_index;
  logic [              FFT_W-1:0] obs_car_bus_i;
  logic [              FFT_W-1:0] obs_car_bus_q;
  logic [              EXP_W-1:0] obs_car_bus_exponent;
  logic [      $bits(desc_t)-1:0] obs_car_bus_desc;
  logic [$bits(sync_state_e)-1:0] obs_ctl_bus_state;
  logic [             TERR_W-1:0] obs_ctl_bus_r;
  logic [              NCO_W-1:0] obs_ctl_bus_nco_corr;
  logic                           obs_ctl_bus_cmd_valid;
  logic [            SHIFT_W-1:0] obs_ctl_bus_shift;
  logic [             STEP_W-1:0] obs_ctl_bus_step;
  logic [      $bits(mode_e)-1:0] obs_sync_bus_mode;
  logic [     $bits(guard_e)-1:0] obs_sync_bus_guard;
  logic                           obs_sync_bus_running;
  logic                           obs_sync_bus_collecting;
  logic                           obs_sync_bus_boundary;
  logic [              SYM_W-1:0] obs_sync_bus_symbol;
  logic [            SHIFT_W-1:0] obs_sync_bus_shift_applied;
  logic [             STEP_W-1:0] obs_sync_bus_step_applied;
  logic                           obs_acq_bus_confirmed;
  logic                           obs_acq_bus_change;
  logic [      $bits(mode_e)-1:0] obs_acq_bus_mode;
  logic [     $bits(guard_e)-1:0] obs_acq_bus_guard;
  logic [              NCO_W-1:0] obs_acq_bus_frac_word;
  logic                           obs_err_bus_valid;
  logic [              SYM_W-1:0] obs_err_bus_symbol;
  logic [             TERR_W-1:0] obs_err_bus_terr;
  logic                           obs_err_bus_terr_ok;
  logic [              ANG_W-1:0] obs_err_bus_cerr;
  logic                           obs_err_bus_cerr_ok;
  logic [           METRIC_W-1:0] obs_err_bus_energy;
  logic [             IOFF_W-1:0] obs_err_bus_ioff;
  logic                           obs_err_bus_ioff_ok;
  logic [                    1:0] obs_err_bus_phase;
  logic                           obs_err_bus_phase_ok;
  logic                           obs_err_bus_prof_ok;
  logic [            SHIFT_W-1:0] obs_err_bus_prof_first;
  logic [            SHIFT_W-1:0] obs_err_bus_prof_last;
  logic [       MAX_BRANCHES-1:0] obs_err_bus_coherent;
  logic                           obs_stat_bus_ev_drop_unlocked;
  logic                           obs_stat_bus_ev_drop_busy;
  logic                           obs_stat_bus_ev_drop_flush;
  logic                           obs_stat_bus_ev_overrun;
  logic                           obs_stat_bus_ev_pass;
  logic                           obs_farrow_in_valid;
  logic                           obs_farrow_out_valid;
  logic [                   15:0] obs_farrow_mu;
  logic [                   15:0] obs_farrow_out_i;
  logic [                   15:0] obs_farrow_out_q;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  jcs_ofdm_gate u_gate (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .adc_data                     (adc_data),
      .adc_valid                    (adc_valid),
      .m_axis_tdata                 (m_axis_tdata),
      .m_axis_tuser                 (m_axis_tuser),
      .m_axis_tlast                 (m_axis_tlast),
      .m_axis_tvalid                (m_axis_tvalid),
      .m_axis_tready                (m_axis_tready),
      .psel                         (psel),
      .penable                      (penable),
      .pwrite                       (pwrite),
      .paddr                        (paddr),
      .pwdata                       (pwdata),
      .pstrb                        (pstrb),
      .prdata                       (prdata),
      .pready                       (pready),
      .pslverr                      (pslverr),
      .irq                          (irq),
      .obs_cfg_bus_cfg              (obs_cfg_bus_cfg),
      .obs_cfg_bus_restart          (obs_cfg_bus_restart),
      .obs_cfg_bus_land             (obs_cfg_bus_land),
      .obs_win_bus_valid            (obs_win_bus_valid),
      .obs_win_bus_first            (obs_win_bus_first),
      .obs_win_bus_last             (obs_win_bus_last),
      .obs_win_bus_branch           (obs_win_bus_branch),
      .obs_win_bus_desc             (obs_win_bus_desc),
      .obs_win_bus_abort            (obs_win_bus_abort),
      .obs_car_bus_valid            (obs_car_bus_valid),
      .obs_car_bus_sos              (obs_car_bus_sos),
      .obs_car_bus_branch           (obs_car_bus_branch),
      .obs_car_bus_index            (obs_car_bus_index),
      .obs_car_bus_i                (obs_car_bus_i),
      .obs_car_bus_q                (obs_car_bus_q),
      .obs_car_bus_exponent         (obs_car_bus_exponent),
      .obs_car_bus_desc             (obs_car_bus_desc),
      .obs_ctl_bus_state            (obs_ctl_bus_state),
      .obs_ctl_bus_r                (obs_ctl_bus_r),
      .obs_ctl_bus_nco_corr         (obs_ctl_bus_nco_corr),
      .obs_ctl_bus_cmd_valid        (obs_ctl_bus_cmd_valid),
      .obs_ctl_bus_shift            (obs_ctl_bus_shift),
      .obs_ctl_bus_step             (obs_ctl_bus_step),
      .obs_sync_bus_mode            (obs_sync_bus_mode),
      .obs_sync_bus_guard           (obs_sync_bus_guard),
      .obs_sync_bus_running         (obs_sync_bus_running),
      .obs_sync_bus_collecting      (obs_sync_bus_collecting),
      .obs_sync_bus_boundary        (obs_sync_bus_boundary),
      .obs_sync_bus_symbol          (obs_sync_bus_symbol),
      .obs_sync_bus_shift_applied   (obs_sync_bus_shift_applied),
      .obs_sync_bus_step_applied    (obs_sync_bus_step_applied),
      .obs_acq_bus_confirmed        (obs_acq_bus_confirmed),
      .obs_acq_bus_change           (obs_acq_bus_change),
      .obs_acq_bus_mode             (obs_acq_bus_mode),
      .obs_acq_bus_guard            (obs_acq_bus_guard),
      .obs_acq_bus_frac_word        (obs_acq_bus_frac_word),
      .obs_err_bus_valid            (obs_err_bus_valid),
      .obs_err_bus_symbol           (obs_err_bus_symbol),
      .obs_err_bus_terr             (obs_err_bus_terr),
      .obs_err_bus_terr_ok          (obs_err_bus_terr_ok),
      .obs_err_bus_cerr             (obs_err_bus_cerr),
      .obs_err_bus_cerr_ok          (obs_err_bus_cerr_ok),
      .obs_err_bus_energy           (obs_err_bus_energy),
      .obs_err_bus_ioff             (obs_err_bus_ioff),
      .obs_err_bus_ioff_ok          (obs_err_bus_ioff_ok),
      .obs_err_bus_phase            (obs_err_bus_phase),
      .obs_err_bus_phase_ok         (obs_err_bus_phase_ok),
      .obs_err_bus_prof_ok          (obs_err_bus_prof_ok),
      .obs_err_bus_prof_first       (obs_err_bus_prof_first),
      .obs_err_bus_prof_last        (obs_err_bus_prof_last),
      .obs_err_bus_coherent         (obs_err_bus_coherent),
      .obs_stat_bus_ev_drop_unlocked(obs_stat_bus_ev_drop_unlocked),
      .obs_stat_bus_ev_drop_busy    (obs_stat_bus_ev_drop_busy),
      .obs_stat_bus_ev_drop_flush   (obs_stat_bus_ev_drop_flush),
      .obs_stat_bus_ev_overrun      (obs_stat_bus_ev_overrun),
      .obs_stat_bus_ev_pass         (obs_stat_bus_ev_pass),
      .obs_farrow_in_valid          (obs_farrow_in_valid),
      .obs_farrow_out_valid         (obs_farrow_out_valid),
      .obs_farrow_mu                (obs_farrow_mu),
      .obs_farrow_out_i             (obs_farrow_out_i),
      .obs_farrow_out_q             (obs_farrow_out_q)
  );

  // ---------------------------------------------------------------------------
  // Buses from the observed nets
  // ---------------------------------------------------------------------------
  assign cfg_bus.cfg               = jcs_cfg_t'(obs_cfg_bus_cfg);
  assign cfg_bus.restart           = obs_cfg_bus_restart;
  assign cfg_bus.land              = obs_cfg_bus_land;

  assign win_bus.valid             = obs_win_bus_valid;
  assign win_bus.first             = obs_win_bus_first;
  assign win_bus.last              = obs_win_bus_last;
  assign win_bus.branch            = obs_win_bus_branch;
  assign win_bus.desc              = desc_t'(obs_win_bus_desc);
  assign win_bus.abort             = obs_win_bus_abort;

  assign car_bus.valid             = obs_car_bus_valid;
  assign car_bus.sos               = obs_car_bus_sos;
  assign car_bus.branch            = obs_car_bus_branch;
  assign car_bus.index             = obs_car_bus_index;
  assign car_bus.i                 = obs_car_bus_i;
  assign car_bus.q                 = obs_car_bus_q;
  assign car_bus.exponent          = obs_car_bus_exponent;
  assign car_bus.desc              = desc_t'(obs_car_bus_desc);

  assign ctl_bus.state             = sync_state_e'(obs_ctl_bus_state);
  assign ctl_bus.r                 = obs_ctl_bus_r;
  assign ctl_bus.nco_corr          = obs_ctl_bus_nco_corr;
  assign ctl_bus.cmd_valid         = obs_ctl_bus_cmd_valid;
  assign ctl_bus.shift             = obs_ctl_bus_shift;
  assign ctl_bus.step              = obs_ctl_bus_step;

  assign sync_bus.mode             = mode_e'(obs_sync_bus_mode);
  assign sync_bus.guard            = guard_e'(obs_sync_bus_guard);
  assign sync_bus.running          = obs_sync_bus_running;
  assign sync_bus.collecting       = obs_sync_bus_collecting;
  assign sync_bus.boundary         = obs_sync_bus_boundary;
  assign sync_bus.symbol           = obs_sync_bus_symbol;
  assign sync_bus.shift_applied    = obs_sync_bus_shift_applied;
  assign sync_bus.step_applied     = obs_sync_bus_step_applied;

  assign acq_bus.confirmed         = obs_acq_bus_confirmed;
  assign acq_bus.change            = obs_acq_bus_change;
  assign acq_bus.mode              = mode_e'(obs_acq_bus_mode);
  assign acq_bus.guard             = guard_e'(obs_acq_bus_guard);
  assign acq_bus.frac_word         = obs_acq_bus_frac_word;

  assign err_bus.valid             = obs_err_bus_valid;
  assign err_bus.symbol            = obs_err_bus_symbol;
  assign err_bus.terr              = obs_err_bus_terr;
  assign err_bus.terr_ok           = obs_err_bus_terr_ok;
  assign err_bus.cerr              = obs_err_bus_cerr;
  assign err_bus.cerr_ok           = obs_err_bus_cerr_ok;
  assign err_bus.energy            = obs_err_bus_energy;
  assign err_bus.ioff              = obs_err_bus_ioff;
  assign err_bus.ioff_ok           = obs_err_bus_ioff_ok;
  assign err_bus.phase             = obs_err_bus_phase;
  assign err_bus.phase_ok          = obs_err_bus_phase_ok;
  assign err_bus.prof_ok           = obs_err_bus_prof_ok;
  assign err_bus.prof_first        = obs_err_bus_prof_first;
  assign err_bus.prof_last         = obs_err_bus_prof_last;
  assign err_bus.coherent          = obs_err_bus_coherent;

  assign stat_bus.ev_drop_unlocked = obs_stat_bus_ev_drop_unlocked;
  assign stat_bus.ev_drop_busy     = obs_stat_bus_ev_drop_busy;
  assign stat_bus.ev_drop_flush    = obs_stat_bus_ev_drop_flush;
  assign stat_bus.ev_overrun       = obs_stat_bus_ev_overrun;
  assign stat_bus.ev_pass          = obs_stat_bus_ev_pass;

  // Farrow of the one branch of variant S
  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    jcs_gate_ddc u_ddc (
        .in_valid (obs_farrow_in_valid),
        .out_valid(obs_farrow_out_valid),
        .mu       (obs_farrow_mu),
        .out_i    (obs_farrow_out_i),
        .out_q    (obs_farrow_out_q)
    );
  end

endmodule
