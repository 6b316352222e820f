# =============================================================================
# gate_flat.tcl : flat netlist with cell functions from Liberty
# =============================================================================
# NETLIST names the synthesized netlist and OUT the flat Verilog. The top is
# renamed jcs_ofdm_gate, so that a stand-in jcs_ofdm can wrap it in the
# top-level testbench.
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [list \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz] {
  read_liberty -ignore_miss_func $lib_dir/$lib
}

# The macros stay cells, simulated by syn/fakeram7_2048x39.sv and
# syn/fakeregfile_64x64.sv
read_liberty -lib $lib_dir/fakeram7_2048x39.lib
read_liberty -lib $lib_dir/fakeregfile_64x64.lib

read_verilog $::env(NETLIST)
hierarchy -check -top jcs_ofdm

# The units carry keep_hierarchy from synthesis. No clean-up runs before the
# export below, because it would keep only one name of each net and drop the
# bus names the testbench looks for (sync_bus.running).
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top jcs_ofdm

# -----------------------------------------------------------------------------
# Nets seen by the top-level testbench, as output ports obs_<bus>_<field>
# -----------------------------------------------------------------------------
# The netlist keeps them bit by bit under their RTL names. A net that is
# missing or has a gap in its bits stops the run.
set observed {
  cfg_bus.cfg cfg_bus.restart cfg_bus.land
  win_bus.valid win_bus.first win_bus.last win_bus.branch win_bus.desc win_bus.abort
  car_bus.valid car_bus.sos car_bus.branch car_bus.index car_bus.i car_bus.q
  car_bus.exponent car_bus.desc
  ctl_bus.state ctl_bus.r ctl_bus.nco_corr ctl_bus.cmd_valid ctl_bus.shift ctl_bus.step
  sync_bus.mode sync_bus.guard sync_bus.running sync_bus.collecting sync_bus.boundary
  sync_bus.symbol sync_bus.shift_applied sync_bus.step_applied
  acq_bus.confirmed acq_bus.change acq_bus.mode acq_bus.guard acq_bus.frac_word
  err_bus.valid err_bus.symbol err_bus.terr err_bus.terr_ok err_bus.cerr err_bus.cerr_ok
  err_bus.energy err_bus.ioff err_bus.ioff_ok err_bus.phase err_bus.phase_ok
  err_bus.prof_ok err_bus.prof_first err_bus.prof_last err_bus.coherent
  stat_bus.ev_drop_unlocked stat_bus.ev_drop_busy stat_bus.ev_drop_flush stat_bus.ev_overrun
  stat_bus.ev_pass
  g_branch[0].u_ddc.u_farrow.in_valid g_branch[0].u_ddc.u_farrow.out_valid
  g_branch[0].u_ddc.u_farrow.mu g_branch[0].u_ddc.u_farrow.out_i
  g_branch[0].u_ddc.u_farrow.out_q
}

set list_file $::env(OUT).nets
yosys cd jcs_ofdm
foreach net $observed {
  set port obs_[string map {. _} [regsub {^g_branch\[0\]\.u_ddc\.u_} $net ""]]
  set pattern [string map {[ ? ] ?} $net]
  tee -q -o $list_file select -list w:$pattern w:$pattern?*?
  set bits {}
  set scalar 0
  set fd [open $list_file]
  foreach line [split [read $fd] "\n"] {
    set name [lindex [split [string trim $line] /] end]
    if {$name eq $net} {
      set scalar 1
    } elseif {[string first "$net\[" $name] == 0 && [regexp {\[(\d+)\]$} $name -> bit]} {
      lappend bits $bit
    }
  }
  close $fd
  # A port of a unit keeps its whole vector under one name
  # (u_farrow.out_i), so its width is read from the wire itself.
  if {$scalar && [llength $bits] == 0} {
    tee -q -o $list_file dump w:$pattern
    set width 0
    set fd [open $list_file]
    foreach line [split [read $fd] "\n"] {
      if {[regexp {^\s*wire\s+(.*?)\s*(\S+)$} $line -> options name] && $name eq "\\$net"} {
        set width 1
        regexp {width (\d+)} $options -> width
      }
    }
    close $fd
    if {$width == 0} {
      error "gate_flat: width of net $net not found in the netlist"
    }
    add -output $port $width
    connect -nomap -nounset -set $port "\\$net"
    continue
  }
  # A net or bit that synthesis tied to a constant has lost its top-level
  # wire, so it is taken from the port of a unit on the same bus
  # (u_fft.car.desc[9]).
  set unit_port [regsub {^(\w+)_bus\.} $net {\1.}]
  if {!$scalar && [llength $bits] == 0} {
    tee -q -o $list_file select -list w:*.$unit_port
    set fd [open $list_file]
    set found [lindex [split [string trim [lindex [split [read $fd] "\n"] 0]] /] end]
    close $fd
    if {$found eq ""} {
      error "gate_flat: net $net not found in the netlist"
    }
    add -output $port 1
    connect -nomap -nounset -set $port "\\$found"
    continue
  }
  if {$scalar} {
    error "gate_flat: net $net is both a wire and a bus in the netlist"
  }

  set width [expr {[tcl::mathfunc::max {*}$bits] + 1}]
  add -output $port $width
  for {set bit 0} {$bit < $width} {incr bit} {
    set source "\\$net\[$bit\]"
    if {$bit ni $bits} {
      tee -q -o $list_file select -list w:*.$unit_port
      set fd [open $list_file]
      set found [lindex [split [string trim [lindex [split [read $fd] "\n"] 0]] /] end]
      close $fd
      if {$found eq ""} {
        error "gate_flat: bit $bit of $net not found in the netlist"
      }
      set source "\\$found\[$bit\]"
    }
    # The ports are new, so no driver needs to be looked up or removed
    connect -nomap -nounset -set "$port\[$bit\]" $source
  }
}
yosys cd ..

# Pin names of the flattened cells are aliases that nothing needs
opt_clean -purge

# Cells without a Liberty function (clock gates) are read as empty modules, so
# any such cell in the netlist leaves a net undriven and fails this check.
check -assert
yosys rename jcs_ofdm jcs_ofdm_gate
stat
write_verilog -noattr $::env(OUT)
