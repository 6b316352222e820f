# jcs_fft unit tests: one testbench built for each variant, checked by NumPy
FFT_RTL := rtl/fft/jcs_fft_pkg.sv rtl/fft/jcs_fft_twiddle_rom.sv rtl/fft/jcs_fft_twiddle.sv \
           rtl/fft/jcs_fft_mem.sv rtl/fft/jcs_fft_collect.sv rtl/fft/jcs_fft_ctrl.sv \
           rtl/fft/jcs_fft_datapath.sv rtl/fft/jcs_fft.sv
FFT_SRC := $(RTL_BASE) $(FFT_RTL) dv/checkers/jcs_fifo_chk.sv dv/checkers/jcs_fft_chk.sv \
           dv/unit/fft/tb_fft.sv
FFT_RUN  = dv/unit/fft/run_fft.sh $(PYTHON)
FFT_ARGS = +verilator+rand+reset+2 +verilator+seed+

$(BUILD)/fft/s/Vtb_fft: $(FFT_SRC)
	$(call vbuild,$(BUILD)/fft/s,tb_fft,$(FFT_SRC) +define+TB_BRANCHES=1)
$(BUILD)/fft/d/Vtb_fft: $(FFT_SRC)
	$(call vbuild,$(BUILD)/fft/d,tb_fft,$(FFT_SRC) +define+TB_BRANCHES=2)

FFT_TESTS := sizes exponent b2b reset drops stall
TESTS += $(foreach t,$(FFT_TESTS),fft_s_$(t) fft_d_$(t))

run-fft_s_%: $(BUILD)/fft/s/Vtb_fft
	@scripts/run_test fft_s_$* $(FFT_RUN) $< $* $(BUILD)/fft/s/$*.log $(FFT_ARGS)11
run-fft_d_%: $(BUILD)/fft/d/Vtb_fft
	@scripts/run_test fft_d_$* $(FFT_RUN) $< $* $(BUILD)/fft/d/$*.log $(FFT_ARGS)12
