// =============================================================================
// acq.vlt : Verilator waivers for jcs_acq
// =============================================================================
`verilator_config

// Read only by the bound checker (sample arriving while accesses are pending)
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq.sv" -match "*'corr_busy'*"

// Normalization keeps the top 17 bits of the shifted sums and drops the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq_metric.sv" -match "*'shift_*'*"

// Q0.8 threshold products keep bits [23:8]; averaged angle wraps to one turn
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq_peak.sv" -match "*'thr_*_product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq_peak.sv" -match "*'s6_avg_step'*"

// Branch 1 correlation and terms exist only in variant D
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq_corr.sv" -match "*'trm_*1'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/jcs_acq_metric.sv" -match "*'sum1_*'*"
