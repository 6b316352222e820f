# =============================================================================
# fft_collect.sby : FFT window collection accounting proof
# =============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang jcs_pkg.sv jcs_fft_pkg.sv jcs_win_if.sv jcs_fifo.sv jcs_fft_collect.sv  jcs_fft_collect_formal.sv --top jcs_fft_collect_formal
setundef -undriven -anyseq
prep -top jcs_fft_collect_formal
memory_map

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/fft/jcs_fft_pkg.sv
../../rtl/if/jcs_win_if.sv
../../rtl/common/jcs_fifo.sv
../../rtl/fft/jcs_fft_collect.sv
jcs_fft_collect_formal.sv
