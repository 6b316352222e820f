# =============================================================================
# loop_actuators.sby : loop actuator timing proof
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang jcs_pkg.sv jcs_acq_if.sv jcs_car_if.sv jcs_cfg_if.sv jcs_cplx_if.sv jcs_ctl_if.sv jcs_err_if.sv jcs_fs_if.sv jcs_stat_if.sv jcs_sync_if.sv jcs_win_if.sv jcs_loop.sv jcs_loop_calc.sv jcs_loop_lock.sv jcs_loop_mul.sv  jcs_loop_formal.sv --top jcs_loop_formal \
  --blackboxed-module jcs_loop_calc
cutpoint -blackbox
setundef -undriven -anyseq
prep -top jcs_loop_formal

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/if/jcs_acq_if.sv
../../rtl/if/jcs_car_if.sv
../../rtl/if/jcs_cfg_if.sv
../../rtl/if/jcs_cplx_if.sv
../../rtl/if/jcs_ctl_if.sv
../../rtl/if/jcs_err_if.sv
../../rtl/if/jcs_fs_if.sv
../../rtl/if/jcs_stat_if.sv
../../rtl/if/jcs_sync_if.sv
../../rtl/if/jcs_win_if.sv
../../rtl/loop/jcs_loop.sv
../../rtl/loop/jcs_loop_calc.sv
../../rtl/loop/jcs_loop_lock.sv
../../rtl/loop/jcs_loop_mul.sv
jcs_loop_formal.sv
