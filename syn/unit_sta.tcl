# =============================================================================
# unit_sta.tcl : slow-corner timing, cells and area of one module
# =============================================================================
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
link_design $::env(UNIT)

create_clock -name clk -period 2563 [get_ports clk]

set out $::env(OUT)
report_checks -path_delay max -group_path_count 3000 -endpoint_path_count 1 \
  -sort_by_slack -format json > $out.json
report_checks -path_delay max -group_path_count 60 -endpoint_path_count 1 \
  -sort_by_slack -fields {net fanout} -digits 1 > $out.txt
puts "UNIT $::env(UNIT)"
report_wns
report_tns
report_design_area
report_cell_usage
