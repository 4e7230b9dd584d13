# Soft classes from the stream to the lane's decode slot, through the real
# ingest, link, border and class store, with a lane stand-in around the
# store. prove runs from reset to a depth that holds three frames into the
# two buffers and the copy of a round taken the cycle after its last beat,
# cover reaches those points, and induct tries the same properties without
# a bound.
[tasks]
prove
cover
induct

[options]
prove: mode bmc
prove: depth 30
cover: mode cover
cover: depth 30
induct: mode prove
induct: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices
induct: abc pdr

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
induct: techmap
induct: opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_syn_ingest.v
rtl/bol_lane_link.v
rtl/bol_lane_border.v
rtl/bol_class_store.v
dv/formal/bol_soft_order_lane.sv
dv/formal/bol_soft_order_formal.sv
