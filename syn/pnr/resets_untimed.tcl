# Reset paths out of timing

source [file join [file dirname [info script]] reset_sources.tcl]

set ets_resets [ets_reset_sources]
if {[llength $ets_resets] == 0} {
  puts "resets: no reset source found"
} else {
  set_false_path -from $ets_resets
  puts "resets: [llength $ets_resets] reset sources untimed before placement"
}
