# =============================================================================
# constraint.sdc : one clock at 48 Fs, port delays
# =============================================================================
set clk_period 2563
set clk_port   [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Port delays in ps. A third of the period is given to the logic outside the
# design on each side for setup, and 20 ps for hold. The same budget holds for a
# unit laid out on its own, whose ports face the neighbouring units.
set in_ports  [delete_from_list [all_inputs] $clk_port]
set out_ports [all_outputs]
set_input_delay  -max [expr {$clk_period / 3}] -clock clk $in_ports
set_input_delay  -min 20                       -clock clk $in_ports
set_output_delay -max [expr {$clk_period / 3}] -clock clk $out_ports
set_output_delay -min 20                       -clock clk $out_ports

# The reset is released by a synchronizer flop outside the design. It is given
# the data budget, so its buffer tree to every flop is timed like a data path.
