// =============================================================================
// eq.vlt : Verilator waivers for jcs_eq
// =============================================================================
`verilator_config

// Pipeline occupancy flags, observed only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq.sv" -match "*'est_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq.sv" -match "*'comb_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq.sv" -match "*'noise_busy'*"

// FIFO pushes are bounded by credits or by the pass schedule, so full is
// never needed; jcs_fifo_chk asserts that no push meets a full FIFO
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_*.sv" -match "*'fifo_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_est.sv" -match "*'fifo_count'*"

// Write-back queues drain at twice the rate they fill (pilot shift of 3 or more)
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_est.sv" -match "*'write_back_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_est.sv" -match "*'write_back_count'*"

// The last register-file macro of a row is wider than the words it holds
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jcs_ram_rf.sv" -match "*'tile_rdata'*"

// The rotators carry the widest of the three tags, the narrower two tie off
// the upper bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_est.sv" -match "*'rotated_tag_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/jcs_eq_est.sv" -match "*'centre_out_tag_wide'*"
