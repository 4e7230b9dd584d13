# Tracker with the zero extension of the falling count mutated

# The wider operand widens the sum, whose low bits are the same modulo
# the weight's width.
[gold]
read_verilog -I @GOLD@ @GOLD@/bol_tracker.v
chparam -set MAX_QUBITS @MAX_QUBITS@ -set MAX_GENS @MAX_GENS@ bol_tracker
prep -top bol_tracker
memory_map
opt_clean

[gate]
read_verilog -I @GATE@ @GATE@/bol_tracker.v
chparam -set MAX_QUBITS @MAX_QUBITS@ -set MAX_GENS @MAX_GENS@ bol_tracker
prep -top bol_tracker
memory_map
opt_clean

# Hand a partition that SAT induction does not settle in ten seconds to PDR
[strategy sat]
use sat
depth 4
timeout 10

[strategy pdr]
use sby
engine abc pdr
