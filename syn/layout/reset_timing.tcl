# Reset timing of the whole block

# Time the reset port
# Placement has buffered the reset fan-out by now, so the clock tree and the
# repairs that follow see a real reset tree. The delays are those of the
# data ports, counted from the block's clock.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] == 0 } {
  error "reset timing: no rst_n port"
}
set_input_delay -max 500 -clock clk $reset_ports
set_input_delay -min 50 -clock clk $reset_ports
puts "reset timing: rst_n timed from clk, 500 ps late and 50 ps early"
