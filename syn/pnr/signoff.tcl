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

# Setup per clock at the slow corner, hold per clock at the fast corner
foreach clock [all_clocks] {
  set name [get_property $clock name]
  foreach {check corner delay} {setup WC max hold BC min} {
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
