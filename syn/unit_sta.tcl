# =============================================================================
# unit_sta.tcl : routed timing and wiring of one unit per corner
# =============================================================================
# FLOW_RESULTS names the flow's results folder of the unit. Every result line
# starts with a key read by pnr_check.

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set results $::env(FLOW_RESULTS)

proc corner_libs {process} {
  global lib_dir
  return [list \
      $lib_dir/asap7sc7p5t_AO_RVT_${process}_nldm_211120.lib.gz \
      $lib_dir/asap7sc7p5t_INVBUF_RVT_${process}_nldm_220122.lib.gz \
      $lib_dir/asap7sc7p5t_OA_RVT_${process}_nldm_211120.lib.gz \
      $lib_dir/asap7sc7p5t_SEQ_RVT_${process}_nldm_220123.lib \
      $lib_dir/asap7sc7p5t_SIMPLE_RVT_${process}_nldm_211120.lib.gz]
}

# The fakeram macro has one Liberty view, used at both corners as the flow does
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach lib [corner_libs $process] {
    read_liberty -corner $corner $lib
  }
  read_liberty -corner $corner $lib_dir/fakeram7_2048x39.lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts "NETS $nets $unrouted"

# -----------------------------------------------------------------------------
# Worst path, slack and total negative slack per corner and check
# -----------------------------------------------------------------------------
proc pin_name {pin} {
  return [string map {" " "_"} [get_full_name $pin]]
}

foreach corner {WC BC} {
  foreach {check delay} {SETUP max HOLD min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
        -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "$check $corner none"
      continue
    }
    # A later search frees the path ends of this one
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [pin_name [get_property $path startpoint]]
    set end [pin_name [get_property $path endpoint]]
    set tns 0.0
    foreach violation [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
        -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
      set tns [expr {$tns + [get_property $violation slack]}]
    }
    puts [format "%s %s %.1f %.1f %s %s" $check $corner $slack $tns $start $end]
  }
}
