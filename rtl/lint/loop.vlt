`verilator_config
// =============================================================================
// loop.vlt : lint waivers of jcs_loop
// =============================================================================

// jcs_loop is the only reader of jcs_acq_if and acts on the confirmation pulse,
// so the peak level acq.metric has no consumer in the design.
lint_off -rule UNUSEDSIGNAL -file "*jcs_acq_if.sv" -match "*'metric'*"
