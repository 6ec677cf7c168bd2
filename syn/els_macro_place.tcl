# The four macros sit at the side edges with their pins, all on the left edge of
# the unturned macro, toward the core. Channel 0 is on the left (mirrored) and
# channel 1 on the right. Each pin edge lies between two M5 strap pairs of the
# supply grid, and each origin keeps the pins on M4 and M5 tracks.
set ram_places {
  u_chan0.u_wbuf.u_data_ram.g_macro.u_macro 6.544 40.032 MY
  u_chan0.u_rbuf.u_data_ram.g_macro.u_macro 6.544 140.016 MY
  u_chan1.u_wbuf.u_data_ram.g_macro.u_macro 203.904 40.032 R0
  u_chan1.u_rbuf.u_data_ram.g_macro.u_macro 203.904 140.016 R0
}

# PIN ACCESS
# The pins are 24 nm squares 24 nm from the macro's M4 supply rails. A V4 via on
# a pin puts its M4 enclosure within spacing of those rails, so V4 is blocked
# along the pin edge, from 60 nm outside to 100 nm inside. Each pin is then
# reached on M4 from outside and the via stands clear of the macro.
set ram_via_outside 0.060
set ram_via_inside 0.100

set block [ord::get_db_block]
set via_layer [[[ord::get_db] getTech] findLayer V4]
foreach {name x y orient} $ram_places {
  # The flop build has no macros
  if {[$block findInst $name] eq "NULL"} {
    continue
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  set box [[$block findInst $name] getBBox]
  set outside [ord::microns_to_dbu $ram_via_outside]
  set inside [ord::microns_to_dbu $ram_via_inside]
  if {$orient eq "MY"} {
    set left [expr {[$box xMax] - $inside}]
    set right [expr {[$box xMax] + $outside}]
  } else {
    set left [expr {[$box xMin] - $outside}]
    set right [expr {[$box xMin] + $inside}]
  }
  odb::dbObstruction_create $block $via_layer $left [$box yMin] $right [$box yMax]
}
