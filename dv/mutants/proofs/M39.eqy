# Collector with the zero padding of the syndrome word count mutated

# The narrower concatenation is zero-extended to the same 32-bit word
[gold]
read_verilog -I @GOLD@ @GOLD@/bol_collector.v @GOLD@/bol_collector_walk.v @GOLD@/bol_collector_dispatch.v
read_verilog -I @GOLD@ @GOLD@/bol_hash_set.v
chparam -set MAX_GENS @MAX_GENS@ -set NUM_ENGINES @NUM_ENGINES@ bol_collector
prep -top bol_collector
memory_map
opt_clean

[gate]
read_verilog -I @GATE@ @GATE@/bol_collector.v @GATE@/bol_collector_walk.v @GATE@/bol_collector_dispatch.v
read_verilog -I @GATE@ @GATE@/bol_hash_set.v
chparam -set MAX_GENS @MAX_GENS@ -set NUM_ENGINES @NUM_ENGINES@ bol_collector
prep -top bol_collector
memory_map
opt_clean

# Hand a partition that SAT induction does not settle in ten seconds, such as
# the hash set's storage, to PDR, which proves those in seconds
[strategy sat]
use sat
depth 4
timeout 10

[strategy pdr]
use sby
engine abc pdr
