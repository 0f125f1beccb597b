# Inputs on the left, outputs on the right, as the data flows
#
# A unit laid out alone can have more ports than one edge of its core holds
# (the coefficient bank drives 606 outputs from a core 42 um high). Its pins
# are then left to the pin placer on all four edges, with the same layers and
# spacing. The check counts the tracks of M4, the platform's pin layer on the
# left and right edges, at the two-track spacing of PLACE_PINS_ARGS and keeps
# a tenth of them for the corners. The flow hides IO_PLACER_H at this stage,
# so the layer is named here.
set block [ord::get_db_block]
set edge_height [[$block getDieArea] dy]
set pitch [[[ord::get_db_tech] findLayer M4] getPitch]
set edge_slots [expr { 0.9 * $edge_height / (2 * $pitch) }]

set inputs 0
set outputs 0
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] ne "SIGNAL" } {
    continue
  }
  switch [$bterm getIoType] {
    INPUT { incr inputs }
    OUTPUT { incr outputs }
  }
}

if { $inputs <= $edge_slots && $outputs <= $edge_slots } {
  set_io_pin_constraint -direction INPUT -region left:*
  set_io_pin_constraint -direction OUTPUT -region right:*
} else {
  puts "pins.tcl: $inputs inputs and $outputs outputs on edges of [format %.0f $edge_slots] pins, placed on every edge"
}
