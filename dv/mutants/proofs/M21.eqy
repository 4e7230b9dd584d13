# Score engine with the padding condition mutated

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

[strategy sat]
use sat
depth 4
