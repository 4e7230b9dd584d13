# Reach probe for the lane proof, expected to fail
[options]
mode bmc
depth 30
expect fail

[engines]
abc bmc3

[script]
read_slang -D FORMAL_REACH --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_lane.v bol_lane_props.sv bol_lane_formal.sv
prep -top bol_lane_formal
# Lower to gates here, then free every undefined bit. The AIGER writer takes
# no x, and a free value covers whatever the x stands for.
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_rank_table.vh
rtl/bol_ram_sp.v
rtl/bol_code_tables.v
rtl/bol_tracker.v
rtl/bol_score_engine.v
rtl/bol_selector.v
rtl/bol_hash_set.v
rtl/bol_collector.v
rtl/bol_commit.v
rtl/bol_term_ctrl.v
rtl/bol_lane.v
dv/formal/bol_lane_props.sv
dv/formal/bol_lane_formal.sv
