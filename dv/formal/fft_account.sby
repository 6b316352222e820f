# =============================================================================
# fft_account.sby : whole FFT window accounting proof
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang jcs_pkg.sv jcs_fft_pkg.sv jcs_cfg_if.sv jcs_win_if.sv jcs_car_if.sv jcs_cplx_if.sv jcs_stat_if.sv jcs_ram_sp.sv jcs_fifo.sv jcs_fft.sv jcs_fft_collect.sv jcs_fft_ctrl.sv jcs_fft_datapath.sv jcs_fft_mem.sv jcs_fft_twiddle.sv jcs_fft_twiddle_rom.sv jcs_fft_formal.sv --top jcs_fft_formal \
  --blackboxed-module jcs_fft_mem --blackboxed-module jcs_fft_twiddle
cutpoint -blackbox
setundef -undriven -anyseq
prep -top jcs_fft_formal
memory_map

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/fft/jcs_fft_pkg.sv
../../rtl/if/jcs_cfg_if.sv
../../rtl/if/jcs_win_if.sv
../../rtl/if/jcs_car_if.sv
../../rtl/if/jcs_cplx_if.sv
../../rtl/if/jcs_stat_if.sv
../../rtl/common/jcs_ram_sp.sv
../../rtl/common/jcs_fifo.sv
../../rtl/fft/jcs_fft.sv
../../rtl/fft/jcs_fft_collect.sv
../../rtl/fft/jcs_fft_ctrl.sv
../../rtl/fft/jcs_fft_datapath.sv
../../rtl/fft/jcs_fft_mem.sv
../../rtl/fft/jcs_fft_twiddle.sv
../../rtl/fft/jcs_fft_twiddle_rom.sv
jcs_fft_formal.sv
