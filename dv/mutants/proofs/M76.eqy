# BP check limit with the padding condition mutated

# The two conditions differ only when the generators fill the check space,
# so the limit is compared at the test size and at the full size, where the
# mutant pads the classes with zero bits.
[gold]
read_verilog -I @GOLD@ @GOLD@/bol_bp_proc_limit.v @PROOFS@/bp_limit_sizes.v
chparam -set MAX_GENS @MAX_GENS@ bp_limit_sizes
prep -top bp_limit_sizes
flatten
memory_map
opt_clean

[gate]
read_verilog -I @GATE@ @GATE@/bol_bp_proc_limit.v @PROOFS@/bp_limit_sizes.v
chparam -set MAX_GENS @MAX_GENS@ bp_limit_sizes
prep -top bp_limit_sizes
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 4
