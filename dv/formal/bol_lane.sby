# Lane invariants and progress on a small build, and the points the bound
# must reach
# The lane's RTL files are listed here twice, in the read_slang line and
# under [files]. The hash set is replaced by its stand-in, which can fill at
# any time, so the sweep fallback is reachable with few generators.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 40
cover: mode cover
cover: depth 60

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_lane.v bol_lane_formal.sv
hierarchy -top bol_lane_formal
proc
flatten
setundef -undriven -anyseq
opt -full
wreduce
peepopt
opt -fast
# Map the table RAMs and the rank table ROMs of the engine to flops and
# logic. The prove task lowers to gates for the AIGER writer, which takes no
# x, so every undefined bit is freed, and a free value covers whatever the x
# stands for.
memory_map -formal
opt -fast
opt -full
wreduce
opt_clean
prove: techmap
prove: opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_rank_table.vh
dv/sva/bol_rank_inverse.vh
rtl/bol_ram_sp.v
rtl/bol_code_tables.v
rtl/bol_tracker.v
rtl/bol_score_engine.v
rtl/bol_selector.v
rtl/bol_collector_walk.v
rtl/bol_collector_dispatch.v
rtl/bol_collector.v
rtl/bol_commit.v
rtl/bol_term_ctrl.v
rtl/bol_lane.v
dv/formal/bol_hash_set_abstract.sv
dv/formal/bol_lane_formal.sv
