# Unit clock and port budgets at 560 MHz
set clk_period 1786
create_clock -name core_clock -period $clk_period [get_ports clk]

# Split a path between two units evenly, half of the cycle on each side of the port. The
# minimum delays stand for the shortest logic on the other side of the port.
set unit_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.50}] -clock core_clock $unit_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $unit_inputs
set_output_delay -max [expr {$clk_period * 0.50}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]
