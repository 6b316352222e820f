# =============================================================================
# csr_tables.sby : continual-pilot table engine proof
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang jcs_pkg.sv jcs_ram_sp.sv jcs_csr_tables.sv jcs_csr_tables_formal.sv --top jcs_csr_tables_formal
prep -top jcs_csr_tables_formal
memory_map

[files]
../../rtl/pkg/jcs_pkg.sv
../../rtl/common/jcs_ram_sp.sv
../../rtl/csr/jcs_csr_tables.sv
jcs_csr_tables_formal.sv
