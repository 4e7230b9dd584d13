# Soft classes from the stream to the lane's decode slot, through the real
# ingest, link, border and class store, with a lane stand-in around the
# store. prove runs from reset to depth 30, which holds three frames of the
# longest soft layout at this size with the takes of all three and the
# checks of their copies, and cover reaches a take in the cycle after the
# last beat and a write of the next frame into the same buffer within three
# cycles of the copy. Neither k-induction at depth 12 nor PDR closed the
# proof without a bound in ten minutes, so the bound stands.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 30
cover: mode cover
cover: depth 30

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bol_soft_order_formal bol_syn_ingest.v bol_lane_link.v bol_class_store.v bol_soft_order_lane.sv bol_lane_border.v bol_soft_order_formal.sv
prep -top bol_soft_order_formal
flatten
setundef -undriven -anyseq
opt -full
memory_map -formal
opt -fast
prove: techmap
prove: opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_syn_ingest.v
rtl/bol_lane_link.v
rtl/bol_lane_border.v
rtl/bol_class_store.v
dv/formal/bol_soft_order_lane.sv
dv/formal/bol_soft_order_formal.sv
