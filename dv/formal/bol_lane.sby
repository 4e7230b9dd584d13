# Lane invariants on one fixed code, proved by parts, and the points the
# bound must reach
# The parts tasks replace the scoring engine, the selector and the hash set
# by stand-ins that keep the rules their own proofs show. parts_prove and
# parts_room_prove run one round from reset to a depth that holds the
# second commit and the selection after it, one with a single fill or
# held-back lane of the hash set and one with a single stretch of short
# output room, and parts_cover reaches those points on the first one's
# model. parts_free_prove leaves every input free to a shallower depth.
# cover_commits runs the real units on a guided harness whose traces also
# meet the proof's assumptions. The parts_window tasks decode at W = 2
# with the inputs of parts_prove and parts_free_prove. The RTL files are
# listed twice, in the read_slang lines and under [files].
[tasks]
parts_prove parts set_event gates
parts_room_prove parts room_stretch gates
parts_cover parts set_event
parts_free_prove parts free_round gates
cover_commits real guided
parts_window_prove parts window_event gates
parts_window_cover parts window_event
parts_window_free_prove parts window_free gates

[options]
parts_prove: mode bmc
parts_prove: depth 80
parts_room_prove: mode bmc
parts_room_prove: depth 80
parts_cover: mode cover
parts_cover: depth 80
parts_free_prove: mode bmc
parts_free_prove: depth 27
cover_commits: mode cover
cover_commits: depth 77
parts_window_prove: mode bmc
parts_window_prove: depth 80
parts_window_cover: mode cover
parts_window_cover: depth 80
parts_window_free_prove: mode bmc
parts_window_free_prove: depth 27

[engines]
parts_prove: abc bmc3
parts_room_prove: abc bmc3
parts_cover: smtbmc yices
parts_free_prove: abc bmc3
cover_commits: smtbmc yices
parts_window_prove: abc bmc3
parts_window_cover: smtbmc yices
parts_window_free_prove: abc bmc3

[script]
set_event: read_slang -G ONE_ROUND=1 -G ONE_SET_EVENT=1 -G FULL_ROOM=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine_abstract.sv bol_selector_abstract.sv bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
room_stretch: read_slang -G ONE_ROUND=1 -G SET_TAKES_ALL=1 -G ONE_ROOM_STRETCH=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine_abstract.sv bol_selector_abstract.sv bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
free_round: read_slang --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine_abstract.sv bol_selector_abstract.sv bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
window_event: read_slang -G WINDOW=2 -G ONE_ROUND=1 -G ONE_SET_EVENT=1 -G FULL_ROOM=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine_abstract.sv bol_selector_abstract.sv bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
window_free: read_slang -G WINDOW=2 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine_abstract.sv bol_selector_abstract.sv bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
guided: read_slang -G GUIDE_COMMITS=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_term_ctrl_chk.sv bol_lane.v bol_lane_formal.sv
hierarchy -top bol_lane_formal
proc
flatten
# Keep the commit points in the real-unit cover task
guided: chformal -cover -remove c:first_selection c:sweep_fallback c:deadline_stop
setundef -undriven -anyseq
opt -full
wreduce
peepopt
opt -fast
# Map the table RAMs, and in the real engine the rank table ROMs, to flops
# and logic. The prove tasks lower to gates for the AIGER writer, which
# takes no x, so every undefined bit is freed, and a free value covers
# whatever the x stands for.
memory_map -formal
opt -fast
opt -full
wreduce
opt_clean
gates: techmap
gates: opt -fast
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
dv/sva/bol_term_ctrl_chk.sv
rtl/bol_lane.v
dv/formal/bol_score_engine_abstract.sv
dv/formal/bol_selector_abstract.sv
dv/formal/bol_hash_set_abstract.sv
dv/formal/bol_lane_formal.sv
