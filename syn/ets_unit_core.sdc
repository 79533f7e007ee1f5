# Core-clock unit constraints (time unit ps, ASAP7)

# Clock
set core_period 1876
create_clock -name clk -period $core_period [get_ports clk]

# Unit boundary budget
# Every port between two units gets half the period on each side, so a
# path from a flop in one unit to a flop in the next fits one period when
# both units keep to their half.
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$core_period * 0.5}] -clock clk $unit_inputs
set_input_delay -min [expr {$core_period * 0.05}] -clock clk $unit_inputs
set_output_delay -max [expr {$core_period * 0.5}] -clock clk [all_outputs]
set_output_delay -min [expr {-$core_period * 0.05}] -clock clk [all_outputs]

# Reset
# The reset comes straight from the synchronizer flop in the top, with no
# logic before it, so it gets a quarter period as the top's reset input does.
set_input_delay -max [expr {$core_period * 0.25}] -clock clk [get_ports rst_n]
set_input_delay -min 0 -clock clk [get_ports rst_n]

# Ports that are also ports of the top keep the top's quarter period
set chip_inputs [get_ports -quiet {s_axil_* m_axi_* pps_in} -filter {direction == input}]
set chip_outputs [get_ports -quiet {s_axil_* m_axi_* alarm* irq pps_out} -filter {direction == output}]
if {[llength $chip_inputs] > 0} {
  set_input_delay -max [expr {$core_period * 0.25}] -clock clk $chip_inputs
  set_input_delay -min [expr {$core_period * 0.05}] -clock clk $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -max [expr {$core_period * 0.25}] -clock clk $chip_outputs
  set_output_delay -min [expr {-$core_period * 0.05}] -clock clk $chip_outputs
}

# Register windows
# A window's read and write strobes are gated by the hit that the unit behind
# the window decodes from the address in the same cycle, so one path runs from
# the register block's address registers through the unit's decode and back
# through one gate to the unit's registers. The cycle is split along that
# path: the addresses leave the register block by 0.3 of the period (a
# register and the skid buffer's select), the unit answers its hit by 0.5,
# and the register block passes the strobe on by 0.65. Half a period on each
# side of the hit would leave the gate no time at all.
set window_addresses [get_ports -quiet {win.write_addr* win.read_addr*}]
set window_hits [get_ports -quiet {win.write_hit win.read_hit}]
set window_strobes [get_ports -quiet {win.write win.read}]
if {[llength $window_addresses] > 0} {
  set_input_delay -max [expr {$core_period * 0.3}] -clock clk $window_addresses
  set_output_delay -max [expr {$core_period * 0.5}] -clock clk $window_hits
  set_input_delay -max [expr {$core_period * 0.65}] -clock clk $window_strobes
}
set regs_addresses [get_ports -quiet {*_win.write_addr* *_win.read_addr*}]
set regs_hits [get_ports -quiet {*_win.write_hit *_win.read_hit}]
set regs_strobes [get_ports -quiet {*_win.write *_win.read}]
if {[llength $regs_addresses] > 0} {
  set_output_delay -max [expr {$core_period * 0.7}] -clock clk $regs_addresses
  set_input_delay -max [expr {$core_period * 0.5}] -clock clk $regs_hits
  set_output_delay -max [expr {$core_period * 0.35}] -clock clk $regs_strobes
}

# Registered ports between units
# These outputs leave the sending unit straight from a flop, and in the top
# nothing but wire lies between that flop and the receiving unit. The sender
# is given a quarter period for its flop and the wire, as the reset's
# synchronizer is, and the receiver the other three quarters, so the pair
# still adds up to one period. A split of 0.15 to 0.85 left the sender too
# short a window between its minimum and maximum output delay. Master time
# comes from the time base's counter, the port state from the port queue's
# state register, the classified time and the statistics updates from
# registers of the checker, and the loss counts from registers in the merge
# and the ring writer.
set registered_outputs [get_ports -quiet {master.now* state* classified* stats.update_* drop_events* lost_records*} \
  -filter {direction == output}]
set registered_inputs [get_ports -quiet {time_in.now* master.now* port_state* watermark* st.update_* st.event_add* st.ring_lost*} \
  -filter {direction == input}]
if {[llength $registered_outputs] > 0} {
  set_output_delay -max [expr {$core_period * 0.75}] -clock clk $registered_outputs
}
if {[llength $registered_inputs] > 0} {
  set_input_delay -max [expr {$core_period * 0.25}] -clock clk $registered_inputs
}

# Step handshake
# The time base drives the step pulse straight from a flop and registers
# step_record_pending on entry, and the merge raises step_record_pending in
# the cycle of the step through one gate. Both ends get the delay of a
# register, as they do in the top.
set step_inputs [get_ports -quiet {time_in.step}]
set step_outputs [get_ports -quiet {time_in.step_record_pending}]
if {[llength $step_inputs] > 0} {
  set_input_delay -max [expr {$core_period * 0.15}] -clock clk $step_inputs
}
if {[llength $step_outputs] > 0} {
  set_output_delay -max [expr {$core_period * 0.15}] -clock clk $step_outputs
}
