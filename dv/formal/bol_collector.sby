# Collector, every generator exactly once per epoch across walk and sweep
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 11
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top bol_collector_formal bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_collector_formal.sv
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
