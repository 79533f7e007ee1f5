# Channel on the pin side of the RAM macros

# Give the macros named in ETS_PIN_HALO_MACROS a wider halo on their pin
# edge (ETS_PIN_HALO, in um) than on the other three sides, so the macro
# placer leaves a routing channel in front of every pin column. The halo
# sides turn with the macro, and the pins of these macros lie on the left
# edge of the master.
set ets_pin_halo_names {}
if {[info exists ::env(ETS_PIN_HALO_MACROS)]} {
  set ets_pin_halo_names $::env(ETS_PIN_HALO_MACROS)
}
lassign $::env(MACRO_PLACE_HALO) ets_side_halo_x ets_side_halo_y
set ets_pin_halo_count 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [$master getName] ni $ets_pin_halo_names} {
    continue
  }
  set_macro_halo -macro_name [$inst getName] \
    -halo [list $::env(ETS_PIN_HALO) $ets_side_halo_y $ets_side_halo_x $ets_side_halo_y]
  incr ets_pin_halo_count
}
puts "macro_pin_halo: $ets_pin_halo_count macros get $::env(ETS_PIN_HALO) um on their pin edge"
