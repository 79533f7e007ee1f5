# Reset paths back into timing

source [file join [file dirname [info script]] reset_sources.tcl]

# Remove the exception before the step writes its constraints, so every
# later step reads the constraints of synthesis unchanged
set ets_resets [ets_reset_sources]
if {[llength $ets_resets] > 0} {
  unset_path_exceptions -from $ets_resets
  puts "resets: [llength $ets_resets] reset sources timed again"
}
