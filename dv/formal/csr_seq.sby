# =============================================================================
# csr_seq.sby : commit sequencer proof
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang jcs_pkg.sv jcs_csr_seq.sv jcs_csr_seq_formal.sv --top jcs_csr_seq_formal
prep -top jcs_csr_seq_formal

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/csr/jcs_csr_seq.sv
jcs_csr_seq_formal.sv
