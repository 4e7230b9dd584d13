# Lane block placement

# Find the core and the lane block's size
set block [ord::get_db_block]
set core [$block getCoreArea]
set lane_master [[$block findInst u_x_lane] getMaster]
set lane_width [ord::dbu_to_microns [$lane_master getWidth]]
set lane_height [ord::dbu_to_microns [$lane_master getHeight]]
set halo [lindex $::env(MACRO_PLACE_HALO) 0]
set grid 0.27

# Snap a coordinate down to the placement grid
proc snap_down { value grid } {
  return [expr { floor($value / $grid) * $grid }]
}

# Count the lane's signal pins on each edge
# The lane's own pin placement chooses its pin edges, and a later netlist
# may move its pins from one edge to another, so the orientation below is
# read from the block's view rather than assumed.
set width_dbu [$lane_master getWidth]
set height_dbu [$lane_master getHeight]
array set edge_pins {left 0 right 0 bottom 0 top 0}
foreach mterm [$lane_master getMTerms] {
  if { [$mterm getSigType] ne "SIGNAL" } {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set x [expr { ([$box xMin] + [$box xMax]) / 2.0 }]
      set y [expr { ([$box yMin] + [$box yMax]) / 2.0 }]
      set distances [list \
        left $x right [expr { $width_dbu - $x }] \
        bottom $y top [expr { $height_dbu - $y }]]
      set nearest left
      set nearest_distance $x
      foreach { edge distance } $distances {
        if { $distance < $nearest_distance } {
          set nearest $edge
          set nearest_distance $distance
        }
      }
      incr edge_pins($nearest)
      break
    }
    break
  }
}
puts "lane pins by edge: left $edge_pins(left), right $edge_pins(right),\
  bottom $edge_pins(bottom), top $edge_pins(top)"

# Orient the lanes
# The lanes stand in the top corners, the X lane at the left and the Z lane
# mirrored at the right, with a channel between them and a band below them
# where the top's own cells are placed. Each lane is turned so that its
# busier horizontal pin edge faces the band and its busier vertical pin
# edge faces the channel.
set flip_vertical [expr { $edge_pins(top) > $edge_pins(bottom) }]
set flip_horizontal [expr { $edge_pins(left) > $edge_pins(right) }]
set x_orient [lindex {R0 MX MY R180} [expr { $flip_vertical + 2 * $flip_horizontal }]]
set z_orient [lindex {MY R180 R0 MX} [expr { $flip_vertical + 2 * $flip_horizontal }]]

# Place the lanes in the top corners
set left [snap_down [expr { [ord::dbu_to_microns [$core xMin]] + $halo + $grid }] $grid]
set right [snap_down [expr { [ord::dbu_to_microns [$core xMax]] - $halo - $lane_width }] $grid]
set top [snap_down [expr { [ord::dbu_to_microns [$core yMax]] - $halo - $lane_height }] $grid]
place_macro -macro_name u_x_lane -location [list $left $top] -orientation $x_orient
place_macro -macro_name u_z_lane -location [list $right $top] -orientation $z_orient
puts "lane placement: u_x_lane at $left $top $x_orient, u_z_lane at $right $top $z_orient"
