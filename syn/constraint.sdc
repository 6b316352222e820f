# =============================================================================
# constraint.sdc : one clock at 48 Fs, port delays
# =============================================================================
set clk_period 2563
set clk_port   [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Port delays in ps. Inputs and outputs are registered on both sides, so a
# third of the period is given to the outside world for setup and 20 ps for hold.
set in_ports  [delete_from_list [all_inputs] $clk_port]
set out_ports [all_outputs]
set_input_delay  -max [expr {$clk_period / 3}] -clock clk $in_ports
set_input_delay  -min 20                       -clock clk $in_ports
set_output_delay -max [expr {$clk_period / 3}] -clock clk $out_ports
set_output_delay -min 20                       -clock clk $out_ports
