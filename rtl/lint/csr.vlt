// =============================================================================
// csr.vlt : Verilator waivers for jcs_csr
// =============================================================================
`verilator_config

// The slave decodes a transfer on PSEL alone, so a transfer whose setup phase
// fell inside a reset still completes from its access phase.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/jcs_csr.sv" -match "*'penable'*"
