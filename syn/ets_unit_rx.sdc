# Receive-clock unit constraints (time unit ps, ASAP7)

# Clock
set rx_period 6400
create_clock -name clk -period $rx_period [get_ports clk]

# Unit boundary budget
# Every port between two units gets half the period on each side, so a
# path from a flop in one unit to a flop in the next fits one period when
# both units keep to their half.
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$rx_period * 0.5}] -clock clk $unit_inputs
set_output_delay -max [expr {$rx_period * 0.5}] -clock clk [all_outputs]

# Boundary hold
# In the top a port of this unit joins two flops on the same receive clock
# tree, and the top asks that path only for the hold of the receiving flop.
# The margin stands for the skew between the two units' branches, which does
# not grow with the period, so it is the core ports' 94 ps and not 0.05 of
# 6.4 ns. The crossing's write port assumes the same figure.
set boundary_hold [expr {1876 * 0.05}]
set_input_delay -min $boundary_hold -clock clk $unit_inputs
set_output_delay -min [expr {-$boundary_hold}] -clock clk [all_outputs]

# Reset
# The reset comes straight from the synchronizer flop in the top, with no
# logic before it, so it gets a quarter period as the top's reset input does.
set_input_delay -max [expr {$rx_period * 0.25}] -clock clk [get_ports rst_n]
set_input_delay -min 0 -clock clk [get_ports rst_n]

# Receive tap ports keep the top's budget
set tap_inputs [get_ports {rx_valid rx_data* rx_ctrl*}]
set_input_delay -max [expr {$rx_period * 0.3}] -clock clk $tap_inputs
set_input_delay -min [expr {$rx_period * 0.05}] -clock clk $tap_inputs
