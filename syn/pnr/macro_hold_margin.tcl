# Hold margin at the RAM macros

# Repair hold into every RAM macro past zero. The macros have one Liberty
# view, read at both corners, that asks for 50 ps of hold at BC as at WC.
# Repair times the paths into their pins with the parasitics of global
# routing, and in the statistics unit the routed layout came out about
# 12 ps below the slack that repair had left on them. The margin is a hold
# uncertainty on the macros' clock pins, set before the clock tree and
# removed again by signoff.tcl, so sign-off times hold against zero.
set ets_block [ord::get_db_block]
set ets_macro_pins {}
foreach clock [all_clocks] {
  foreach pin [all_registers -clock $clock -clock_pins] {
    set inst [$ets_block findInst [get_full_name [get_cells -of_objects $pin]]]
    if {$inst ne "NULL" && [[$inst getMaster] isBlock]} {
      lappend ets_macro_pins $pin
    }
  }
}

if {[llength $ets_macro_pins] > 0} {
  set_clock_uncertainty -hold $::env(ETS_MACRO_HOLD_MARGIN) $ets_macro_pins
}
puts "macro_hold_margin: hold repaired $::env(ETS_MACRO_HOLD_MARGIN) ps past zero at\
  [llength $ets_macro_pins] macro clock pins"
