`verilator_config
// The package and the interfaces define the full set of shared widths and
// fields; a variant that leaves some of them unused is not a fault.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jcs_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
