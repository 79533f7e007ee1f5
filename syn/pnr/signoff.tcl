# Sign-off figures of a finished layout

set signoff_file [file join $::env(REPORTS_DIR) signoff.rpt]
set channel [open $signoff_file w]

# Write one section line
proc signoff_put {channel key args} {
  puts $channel "$key [join $args { }]"
}

# Time hold at the macros against zero, without the margin of repair
set signoff_block [ord::get_db_block]
foreach clock [all_clocks] {
  foreach pin [all_registers -clock $clock -clock_pins] {
    set inst [$signoff_block findInst [get_full_name [get_cells -of_objects $pin]]]
    if {$inst ne "NULL" && [[$inst getMaster] isBlock]} {
      unset_clock_uncertainty -hold $pin
    }
  }
}

# Write each clock's period
foreach clock [all_clocks] {
  signoff_put $channel period [get_property $clock name] [format %.1f [get_property $clock period]]
}

# Setup and hold per clock at both corners
foreach clock [all_clocks] {
  set name [get_property $clock name]
  foreach {check corner delay} {setup WC max hold WC min setup BC max hold BC min} {
    set worst ""
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 100000 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -to [get_clocks $name]] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    signoff_put $channel clock $name $check $corner wns $worst tns $total failing $failing
  }
}

# Count register clock pins that no clock reaches
set clocked_pins [dict create]
foreach clock [all_clocks] {
  foreach pin [all_registers -clock $clock -clock_pins] {
    dict set clocked_pins [get_full_name $pin] 1
  }
}
set unclocked 0
foreach pin [all_registers -clock_pins] {
  if {![dict exists $clocked_pins [get_full_name $pin]]} {
    incr unclocked
  }
}
signoff_put $channel unclocked_registers $unclocked

# Count endpoints that no clock constrains
set unconstrained_ends [dict create]
foreach path [find_timing_paths -unconstrained -path_delay max -path_group unconstrained \
    -group_path_count 1000000 -endpoint_path_count 1] {
  if {[get_property $path endpoint_clock] eq ""} {
    dict set unconstrained_ends [get_full_name [get_property $path endpoint]] 1
  }
}
signoff_put $channel unconstrained_endpoints [dict size $unconstrained_ends]

# Check every data port for a minimum and a maximum delay. The delays are
# read back from the constraints as written, where a figure that is the
# same for both appears on one line without -min or -max, and counts as
# neither.
set clock_sources [dict create]
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    dict set clock_sources [get_full_name $source] 1
  }
}
set delay_file [file join $::env(REPORTS_DIR) signoff_port_delays.sdc]
write_sdc -no_timestamp $delay_file
set port_delays [dict create]
set delay_channel [open $delay_file r]
foreach line [split [read $delay_channel] "\n"] {
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  if {![regexp {\[get_ports \{(.*)\}\]$} $line -> names]} {
    error "signoff: cannot read port delay line: $line"
  }
  set kinds {}
  foreach kind {min max} {
    if {[string match "* -$kind *" $line]} {
      lappend kinds $kind
    }
  }
  foreach port $names {
    foreach kind $kinds {
      dict set port_delays $direction,$port,$kind 1
    }
  }
}
close $delay_channel
set port_count 0
set no_min 0
set no_max 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {[dict exists $clock_sources $name]} {
      continue
    }
    incr port_count
    if {![dict exists $port_delays $direction,$name,min]} {
      incr no_min
    }
    if {![dict exists $port_delays $direction,$name,max]} {
      incr no_max
    }
  }
}
signoff_put $channel port_delays ports $port_count no_min $no_min no_max $no_max

# Note whether timing rests on parasitics extracted from the routed wires.
# The router's extraction in the final report stops on a net whose metal
# misses one of its pins or touches another net, so a layout with a net
# routed in part fails there and never reaches these figures.
if {[info exists ::env(RCX_RULES)] && $::env(RCX_RULES) ne ""
    && [file exists [file join $::env(RESULTS_DIR) 6_final.spef]]} {
  signoff_put $channel parasitics extracted
} else {
  signoff_put $channel parasitics estimated
}

# Count signal nets of two pins or more without wires
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
signoff_put $channel routing nets $routed unrouted $unrouted

# Design rule faults of the router and antenna faults
set drc_count 0
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {[file exists $drc_file]} {
  set drc_channel [open $drc_file r]
  set text_lines 0
  foreach line [split [read $drc_channel] "\n"] {
    if {[string trim $line] ne ""} {
      incr text_lines
    }
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $drc_channel

  # A report with text but no fault line is of an unknown form, so it is
  # written as unreadable instead of as zero faults
  if {$drc_count == 0 && $text_lines > 0} {
    signoff_put $channel drc unreadable
  } else {
    signoff_put $channel drc $drc_count
  }
} else {
  signoff_put $channel drc missing
}
set antenna_nets [check_antennas -report_file [file join $::env(REPORTS_DIR) signoff_antenna.rpt]]
signoff_put $channel antenna $antenna_nets

# Area, utilization and macros
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set macro_count 0
set instance_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  incr instance_count
  if {[$master isBlock]} {
    incr macro_count
  }
}
signoff_put $channel core_area [format %.1f $core_area]
signoff_put $channel utilization [format %.2f [expr {100.0 * $cell_area / $core_area}]]
signoff_put $channel instances $instance_count
signoff_put $channel macros $macro_count

# Power at the slow corner
close $channel
report_power -corner WC > [file join $::env(REPORTS_DIR) signoff_power.rpt]
puts "signoff: figures in $signoff_file"
