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

# Place the lanes in the top corners
# The lane's own pin placement puts its pins on its right and bottom edges.
# The X lane stands as drawn at the top left and the Z lane mirrored at the
# top right, so both pin edges face the channel between the lanes and the
# band below them, where the top's own cells are placed.
set left [snap_down [expr { [ord::dbu_to_microns [$core xMin]] + $halo + $grid }] $grid]
set right [snap_down [expr { [ord::dbu_to_microns [$core xMax]] - $halo - $lane_width }] $grid]
set top [snap_down [expr { [ord::dbu_to_microns [$core yMax]] - $halo - $lane_height }] $grid]
place_macro -macro_name u_x_lane -location [list $left $top] -orientation R0
place_macro -macro_name u_z_lane -location [list $right $top] -orientation MY
puts "lane placement: u_x_lane at $left $top R0, u_z_lane at $right $top MY"
