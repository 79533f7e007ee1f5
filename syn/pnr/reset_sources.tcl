# Reset sources of a block

# Collect the reset ports and the last stage of every reset synchronizer
proc ets_reset_sources {} {
  set sources [get_ports -quiet {rst_n core_rst_n rx_rst_n rx_rst_n[*]}]
  foreach cell [get_cells -quiet -hierarchical {*u_core_reset*stage* *u_rx_reset*stage*}] {
    if {[get_property $cell is_sequential]} {
      lappend sources $cell
    }
  }
  return $sources
}
