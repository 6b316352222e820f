# =============================================================================
# top_sta.tcl : slow-corner timing of every unit inside the whole design
# =============================================================================
# NETLIST names the synthesized netlist, OUT an existing output folder.
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_2048x39.lef
set lib_dir $platform/lib/NLDM
foreach lib [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/fakeram7_2048x39.lib] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design jcs_ofdm

# Registers and macros only, ports are not timed
create_clock -name clk -period 2563 [get_ports clk]

set out $::env(OUT)
set storage [concat [all_registers -cells] \
  [get_cells -hierarchical -filter "ref_name == fakeram7_2048x39"]]

# Units by instance name prefix
set units {
  jcs_ddc0  {^g_branch\\?\[0}
  jcs_ddc1  {^g_branch\\?\[1}
  jcs_acq   ^u_acq
  jcs_fft   ^u_fft
  jcs_pilot ^u_pilot
  jcs_loop  ^u_loop
  jcs_eq    ^u_eq
  jcs_csr   ^u_csr
}
foreach {unit prefix} $units {
  set cells {}
  foreach cell $storage {
    if {[regexp $prefix [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  puts "UNIT $unit storage [llength $cells]"
  report_checks -path_delay max -from $cells -to $cells -group_path_count 3000 \
    -endpoint_path_count 1 -sort_by_slack -format json > $out/$unit.json
  report_checks -path_delay max -from $cells -to $cells -group_path_count 20 \
    -endpoint_path_count 1 -sort_by_slack -fields {net fanout} > $out/$unit.txt
}

puts "DESIGN"
report_checks -path_delay max -group_path_count 3000 -endpoint_path_count 1 \
  -sort_by_slack -format json > $out/jcs_ofdm.json
report_worst_slack -max
report_tns
