# Port timing before clock tree synthesis

# Pick the reference register
# Every port of a unit or of the lane is driven or sampled by a register of
# the rest of the block on the same clock tree, and every port of the whole
# block by a register of the chip around it, whose tree is balanced to this
# block's insertion delay. So an edge reaches the port's other register
# about as late as it reaches this module's own registers. Counting the port
# delays from the ideal clock instead would ask for the whole insertion
# delay in hold buffers on every input, and leave none of the period to a
# registered output.
set flop_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name =~ DFF*"] -filter "name == CLK"]
if { [llength $flop_clock_pins] == 0 } {
  error "port timing: no flip-flop clock pin to count the port delays from"
}
set pin_names {}
foreach pin $flop_clock_pins {
  lappend pin_names [get_full_name $pin]
}
set reference_pin [lindex [lsort $pin_names] 0]
puts "port timing: port delays counted from the clock at $reference_pin"

# Count the data port delays from that register
# PORT_MIN_INPUT_DELAY, where the settings give one, replaces the 50 ps
# minimum on every input, reset included.
set min_input_delay 50
if { [info exists ::env(PORT_MIN_INPUT_DELAY)] && $::env(PORT_MIN_INPUT_DELAY) != "" } {
  set min_input_delay $::env(PORT_MIN_INPUT_DELAY)
}
puts "port timing: minimum input delay $min_input_delay ps"
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach side {-max -min} value [list 500 $min_input_delay] {
  set_input_delay $side $value -clock clk -reference_pin $reference_pin $data_inputs
}
foreach side {-max -min} value {500 50} {
  set_output_delay $side $value -clock clk -reference_pin $reference_pin [all_outputs]
}

# Time the reset port
# Placement has buffered the reset fan-out by now, so the clock tree and the
# repairs that follow see a real reset tree rather than one net to every
# flop. The reset takes the data inputs' minimum delay, because in the lane
# block a border register drives it with no logic between, as it drives
# the data inputs.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  foreach side {-max -min} value [list 500 $min_input_delay] {
    set_input_delay $side $value -clock clk -reference_pin $reference_pin $reset_ports
  }
}
