# =============================================================================
# ddc_farrow.sby : Farrow advance and output strobe proof
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang jcs_pkg.sv jcs_ddc_farrow.sv jcs_ddc_farrow_formal.sv --top jcs_ddc_farrow
prep -top jcs_ddc_farrow

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/ddc/jcs_ddc_farrow.sv
jcs_ddc_farrow_formal.sv
