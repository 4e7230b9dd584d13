# Score engine with the zero padding of the +1 vector mutated

# The wider concatenation is cut back to the same padded vector, so the
# two netlists are alike after elaboration.
[gold]
read_verilog -I @GOLD@ @GOLD@/bol_score_engine.v
chparam -set MAX_GENS @MAX_GENS@ bol_score_engine
prep -top bol_score_engine
memory_map
opt_clean

[gate]
read_verilog -I @GATE@ @GATE@/bol_score_engine.v
chparam -set MAX_GENS @MAX_GENS@ bol_score_engine
prep -top bol_score_engine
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
