# Routing blockage at the pin edge of the register-file macros

# The fakeregfile macros put all their M4 pins on one edge, 144 nm apart, and
# a single M5 track lies over that column. A via from each pin to M5 puts the
# M5 wires of neighbouring pins end to end on that track, and its M4 enclosure
# reaches the ends of the macro's own supply rails. M5 is therefore blocked
# along the pin edge, so the pins leave on M4 into the halo before they turn.
set reach [ord::microns_to_dbu 0.240]
set block [ord::get_db_block]
set m5 [[$block getTech] findLayer M5]
set blocked 0

foreach inst [$block getInsts] {
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }
  set box [$inst getBBox]
  set orient [$inst getOrient]

  # Find the pin edge as the macro is turned
  switch -- $orient {
    R0 - MX {
      set edge [$box xMin]
    }
    MY - R180 {
      set edge [$box xMax]
    }
    default {
      error "macro_pin_edge: [$inst getName] is turned $orient, which puts its pins on a horizontal edge"
    }
  }
  odb::dbObstruction_create $block $m5 [expr {$edge - $reach}] [$box yMin] \
    [expr {$edge + $reach}] [$box yMax]
  incr blocked
}
puts "macro_pin_edge: blocked M5 along the pins of $blocked register-file macros"
