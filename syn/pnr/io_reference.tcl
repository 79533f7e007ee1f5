# Port delays from the clock tree

# The budgets count a port delay from the clock edge at the clock port.
# The flop on the other side of every port, whether in the next unit or in
# the chip around ets_top (AXI, interrupt, alarms, 1PPS, the PCS behind the
# receive taps), is clocked from the same clock, balanced with this
# block's tree, so it sees the edge at about the tree's insertion delay.
# Once the tree is built, each port delay, minimum and maximum alike, is
# counted from the clock's arrival at a register near the core center.
# Timed from the ideal edge, hold repair pads every input by the whole
# insertion delay, and the padding then misses setup at WC.

# Find the register clock pin of a clock nearest the core center
proc ets_center_clock_pin {clock} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set center_x [expr {([$core xMin] + [$core xMax]) / 2.0}]
  set center_y [expr {([$core yMin] + [$core yMax]) / 2.0}]
  set best ""
  set best_distance 0.0
  foreach pin [all_registers -clock $clock -clock_pins] {
    set inst [$block findInst [get_full_name [get_cells -of_objects $pin]]]
    if {$inst eq "NULL" || [[$inst getMaster] isBlock]} {
      continue
    }
    set box [$inst getBBox]
    set distance [expr {abs(([$box xMin] + [$box xMax]) / 2.0 - $center_x)
      + abs(([$box yMin] + [$box yMax]) / 2.0 - $center_y)}]
    if {$best eq "" || $distance < $best_distance} {
      set best $pin
      set best_distance $distance
    }
  }
  return $best
}

# Pick a reference pin per clock
set ets_reference {}
foreach clock [all_clocks] {
  set name [get_property $clock name]
  set pin [ets_center_clock_pin $clock]
  if {$pin eq ""} {
    puts "io_reference: clock $name has no register, its port delays stay from the edge"
    continue
  }
  dict set ets_reference $name [get_full_name $pin]
  puts "io_reference: clock $name counted from [get_full_name $pin]"
}

# Write the port delays as they stand, then set each again from its pin
set ets_delay_file [file join $::env(OBJECTS_DIR) io_reference_before.sdc]
write_sdc -no_timestamp $ets_delay_file
set channel [open $ets_delay_file r]
set ets_delay_lines {}
foreach line [split [read $channel] "\n"] {
  if {[regexp {^set_(input|output)_delay } $line]} {
    lappend ets_delay_lines $line
  }
}
close $channel

set ets_moved 0
set ets_kept 0
set ets_commands {}
foreach line $ets_delay_lines {
  if {![regexp {^(set_\S+_delay) (.*) -clock \[get_clocks \{(\S+)\}\] (.*) \[get_ports \{(.*)\}\]$} \
      $line -> command head clock options port]} {
    error "io_reference: cannot read port delay line: $line"
  }
  if {[string match "*-reference_pin*" $options]} {
    error "io_reference: port $port already has a reference pin"
  }
  if {![dict exists $ets_reference $clock]} {
    lappend ets_commands $line
    incr ets_kept
  } else {
    set pin [dict get $ets_reference $clock]
    lappend ets_commands "$command $head -clock \[get_clocks {$clock}\] $options\
      -reference_pin \[get_pins {$pin}\] \[get_ports {$port}\]"
    incr ets_moved
  }
}

foreach clock [all_clocks] {
  unset_input_delay -clock $clock [all_inputs]
  unset_output_delay -clock $clock [all_outputs]
}
foreach command $ets_commands {
  eval $command
}
puts "io_reference: $ets_moved port delays counted from the tree, $ets_kept from the edge"
