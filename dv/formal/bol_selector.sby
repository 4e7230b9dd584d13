# Selector, best entry written since the last clear, bounded
# The small task has one engine and two generators, which takes it two
# steps further, past a rescore ahead of a selection.
[tasks]
prove full
cover full
prove_small small

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8
prove_small: mode bmc
prove_small: depth 10

[engines]
prove: abc bmc3
cover: smtbmc bitwuzla
prove_small: abc bmc3

[script]
full: read_slang --top bol_selector_formal bol_selector.v bol_selector_formal.sv
small: read_slang -G MAX_GENS=2 -G NUM_ENGINES=1 --top bol_selector_formal bol_selector.v bol_selector_formal.sv
prep -top bol_selector_formal
flatten
opt -full
prove: techmap
prove: opt -fast
prove_small: techmap
prove_small: opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_selector.v
dv/formal/bol_selector_formal.sv
