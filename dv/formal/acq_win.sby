# =============================================================================
# acq_win.sby : window generator spacing proof
# =============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang jcs_pkg.sv jcs_win_if.sv jcs_sync_if.sv jcs_acq_win.sv jcs_acq_win_formal.sv --top jcs_acq_win_formal
prep -top jcs_acq_win_formal

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/if/jcs_win_if.sv
../../rtl/if/jcs_sync_if.sv
../../rtl/acq/jcs_acq_win.sv
jcs_acq_win_formal.sv
