`verilator_config
// The package and the interfaces define the full set of shared widths and
// fields; a variant that leaves some of them unused is not a fault.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jcs_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
// The window interface's discard strobe is named abort; Verilator mangles the
// name in its C++ output, so the clash with the C library name is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/if/jcs_win_if.sv"
