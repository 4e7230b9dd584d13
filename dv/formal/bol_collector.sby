# Collector, every generator exactly once per epoch across walk and sweep
[tasks]
prove
cover
prove_full
cover_full

[options]
prove: mode bmc
prove: depth 13
cover: mode cover
cover: depth 13
prove_full: mode bmc
prove_full: depth 13
cover_full: mode cover
cover_full: depth 13

[engines]
# Run the four-generator proof on Bitwuzla, because the AIG engine did not
# finish its step 12 in 20 minutes
prove: abc bmc3
prove_full: smtbmc bitwuzla
cover: smtbmc yices
cover_full: smtbmc yices

[script]
# Two generators in CI, four in the full run
prove: read_slang -G MAX_GENS=2 --top bol_collector_formal bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_collector_formal.sv
cover: read_slang -G MAX_GENS=2 --top bol_collector_formal bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_collector_formal.sv
prove_full: read_slang -G MAX_GENS=4 --top bol_collector_formal bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_collector_formal.sv
cover_full: read_slang -G MAX_GENS=4 --top bol_collector_formal bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_collector_formal.sv
# Free the stand-in's choices before any optimisation can fold them
hierarchy -top bol_collector_formal
setundef -undriven -anyseq
prep -top bol_collector_formal

[files]
rtl/bol_defs.vh
rtl/bol_collector_walk.v
rtl/bol_collector_dispatch.v
rtl/bol_collector.v
dv/formal/bol_hash_set_abstract.sv
dv/formal/bol_collector_formal.sv
