# =============================================================================
# top_sta.tcl : slow-corner timing, cells and area per unit
# =============================================================================
# NETLIST names the synthesized netlist, SDC the constraints, OUT an existing
# output folder. Every result line starts with a key read by synth_summary.

# -----------------------------------------------------------------------------
# Libraries, netlist and constraints
# -----------------------------------------------------------------------------
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_2048x39.lef
read_lef $platform/lef/fakeregfile_64x64.lef
set lib_dir $platform/lib/NLDM
foreach lib [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/fakeram7_2048x39.lib \
    $lib_dir/fakeregfile_64x64.lib] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design jcs_ofdm
read_sdc $::env(SDC)

# The reset net is not buffered before placement, so its paths are timed only
# after layout. Every other path, ports included, is timed here.
set_false_path -from [get_ports rst_n]

set out $::env(OUT)

# -----------------------------------------------------------------------------
# Units by instance name prefix
# -----------------------------------------------------------------------------
set units {
  jcs_ddc   {^g_branch\\?\[[0-9]\\?\]\\?[./]u_ddc}
  jcs_acq   ^u_acq
  jcs_fft   ^u_fft
  jcs_pilot ^u_pilot
  jcs_loop  ^u_loop
  jcs_eq    ^u_eq
  jcs_csr   ^u_csr
}

proc unit_of {name} {
  global units
  foreach {unit prefix} $units {
    if {[regexp $prefix $name]} {
      return $unit
    }
  }
  return jcs_ofdm
}

# -----------------------------------------------------------------------------
# Cells, area and macros
# -----------------------------------------------------------------------------
foreach {unit prefix} [concat $units {jcs_ofdm {}}] {
  set count($unit) 0
  set area($unit) 0.0
  set macros($unit) 0
  set storage($unit) {}
}
foreach cell [all_registers -cells] {
  set register([get_full_name $cell]) 1
}
foreach cell [get_cells -hierarchical *] {
  set master [get_property $cell liberty_cell]
  if {$master eq ""} {
    continue
  }
  set name [get_full_name $cell]
  set unit [unit_of $name]
  incr count($unit)
  set area($unit) [expr {$area($unit) + [get_property $master area]}]
  if {[get_name $master] in {fakeram7_2048x39 fakeregfile_64x64}} {
    incr macros($unit)
    lappend storage($unit) $cell
  } elseif {[info exists register($name)]} {
    lappend storage($unit) $cell
  }
}

# -----------------------------------------------------------------------------
# Worst register-to-register path of each unit
# -----------------------------------------------------------------------------
proc worst {tag args} {
  set path [lindex [find_timing_paths -path_delay max {*}$args] 0]
  if {$path eq ""} {
    puts "SLACK $tag none"
    return
  }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "SLACK %s %.1f %s %s" $tag [get_property $path slack] $start $end]
}

set total_count 0
set total_area 0.0
set total_macros 0
foreach {unit prefix} $units {
  puts [format "CELLS %s %d %.1f %d" $unit $count($unit) $area($unit) $macros($unit)]
  incr total_count $count($unit)
  set total_area [expr {$total_area + $area($unit)}]
  incr total_macros $macros($unit)
  worst $unit -from $storage($unit) -to $storage($unit)
  report_checks -path_delay max -from $storage($unit) -to $storage($unit) \
    -group_path_count 10 -endpoint_path_count 1 -sort_by_slack -fields {net fanout} \
    > $out/$unit.txt
}
incr total_count $count(jcs_ofdm)
set total_area [expr {$total_area + $area(jcs_ofdm)}]
puts [format "CELLS glue %d %.1f %d" $count(jcs_ofdm) $area(jcs_ofdm) $macros(jcs_ofdm)]
puts [format "CELLS jcs_ofdm %d %.1f %d" $total_count $total_area $total_macros]

# -----------------------------------------------------------------------------
# Whole design, ports included
# -----------------------------------------------------------------------------
worst jcs_ofdm
worst inputs -from [all_inputs]
worst outputs -to [all_outputs]
set hold [lindex [find_timing_paths -path_delay min] 0]
puts [format "HOLD jcs_ofdm %.1f %s %s" [get_property $hold slack] \
  [get_full_name [get_property $hold startpoint]] [get_full_name [get_property $hold endpoint]]]
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
  -fields {net fanout} > $out/jcs_ofdm.txt
report_checks -path_delay max -group_path_count 3000 -endpoint_path_count 1 -sort_by_slack \
  -format json > $out/jcs_ofdm.json
puts "TNS [format %.1f [total_negative_slack -max]]"
puts "END"
