# Lane block power grid

# Connect the supplies
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Build the cell rails, the ring and the M5 stripes
# The M5 stripes are the block's supply pins. The top's M6 stripes cross the
# block and drop onto them, so the block keeps M6 and above free.
define_pdn_grid -name {block} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {block} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
add_pdn_stripe -grid {block} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring
add_pdn_connect -grid {block} -layers {M1 M2}
add_pdn_connect -grid {block} -layers {M2 M5}
add_pdn_connect -grid {block} -layers {M4 M5}

# Reach the RAM macros' M4 rails from the M5 stripes
# With a 2 um halo around each macro, the grid put a short M5 strap into the
# channel between two macro columns, in two pieces that met end to end
# 0.048 um apart across, and that jog was the one DRC violation of the lane
# block's layout. A 1 um halo gave the same floorplan one straight strap.
define_pdn_grid -name {ram} -voltage_domains {CORE} -macro -default \
  -orient {R0 R180 MX MY} -halo {1.0 1.0 1.0 1.0}
add_pdn_connect -grid {ram} -layers {M4 M5}
define_pdn_grid -name {ram_turned} -voltage_domains {CORE} -macro -default \
  -orient {R90 R270 MXR90 MYR90} -halo {1.0 1.0 1.0 1.0}
add_pdn_connect -grid {ram_turned} -layers {M4 M5}
