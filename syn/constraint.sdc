# Core clock of 560 MHz at the slow corner
current_design aa_top

set clk_period 1786
create_clock -name core_clock -period $clk_period [get_ports clk]

# Link, command and I2C inputs
set data_inputs [list s_strobe s_link_data* s_fcmd* i2c_scl i2c_sda]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports $data_inputs]
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock [get_ports $data_inputs]

# Reset enters through the reset synchronizers, so it is timed as an ordinary input
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports rst]
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock [get_ports rst]

# Output words, valid and the SDA driver
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]
