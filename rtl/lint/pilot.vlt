// =============================================================================
// pilot.vlt : Verilator waivers for jcs_pilot
// =============================================================================
`verilator_config

// Every stage receives the whole symbol parameter set and the carrier record,
// and each uses only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_*.sv" -match "*'sym'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_*.sv" -match "*'in_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_search.sv" -match "*'a_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_cpdiff.sv" -match "*'early_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_cpdiff.sv" -match "*'late_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot.sv" -match "*'rot_rec'*"

// Boost and table lengths of the latched pilot bank are read elsewhere
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_setup.sv" -match "*'held_pilot'*"

// Guard bits below the rounding point are dropped by design
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_vector.sv" -match "*'angle_round'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_vector.sv" -match "*'mag_round'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_cpdiff.sv" -match "*'theta_round'*"

// The table prefetch is bounded by credits, so full is never needed;
// jcs_fifo_chk asserts that no push meets a full FIFO
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_cptab.sv" -match "*'fifo_full'*"

// Prefetch state observed only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot.sv" -match "*'table_pending'*"

// The level quotient saturates on overflow by itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/jcs_pilot_search.sv" -match "*'level_overflow'*"
