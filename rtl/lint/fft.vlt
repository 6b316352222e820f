// =============================================================================
// fft.vlt : Verilator lint waivers for jcs_fft
// =============================================================================
`verilator_config

// The ownership table and the wide butterfly results are read only by the
// bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft.sv" -match "*'owner'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft_datapath.sv" -match "*_wide'*"

// The job queue has one entry per buffer and every queued job holds a buffer,
// so it cannot fill; jcs_fifo_chk checks it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft_collect.sv" -match "*'fifo_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft_collect.sv" -match "*'fifo_count'*"

// The bank takes the outer address bits and the row the inner ones.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft_pkg.sv" -match "*'addr'*"

// Profile points are issued against free places, so the FIFO never fills
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/jcs_fft.sv" -match "*'prof_full'*"
