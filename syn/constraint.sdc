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

# Output words and the SDA driver
set data_outputs [list m_data* i2c_sda_oe]
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports $data_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [get_ports $data_outputs]

# Output valid
# m_valid is decoded at the port from votes of the phase, lock and late-slot copies instead of
# leaving a register. The votes, compare and majority add four to five cell levels, about 100 to
# 130 ps at the slow corner, which fits in the part of the cycle that the maximum delay leaves,
# so it shares the budget of the words. It can glitch while it settles, which the receiver does
# not see at its clock edge.
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports m_valid]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [get_ports m_valid]
