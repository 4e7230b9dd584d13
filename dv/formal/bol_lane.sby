# Lane invariants and progress on a small build with one fixed code, and
# the points the bound must reach
# The lane's RTL files are listed here twice, in the read_slang line and
# under [files]. The hash set is replaced by its stand-in, which can fill at
# any time, so the sweep fallback is reachable with few generators. The
# commit covers run on a guided harness (GUIDE_COMMITS) whose traces also
# meet the proof's assumptions, and the early covers on the proof's own.
# A depth of 77 holds the selection after the second commit, which the
# commit cover reaches at step 76.
[tasks]
prove free_round gates
prove_round one_round gates
prove_inv3 free_round gates
cover free_round
cover_commits guided

[options]
prove: mode bmc
prove: depth 77
prove_round: mode bmc
prove_round: depth 77
prove_inv3: mode bmc
prove_inv3: depth 77
cover: mode cover
cover: depth 40
cover_commits: mode cover
cover_commits: depth 77

[engines]
prove: abc bmc3
prove_round: abc bmc3
prove_inv3: abc bmc3
cover: smtbmc yices
cover_commits: smtbmc yices

[script]
guided: read_slang -G GUIDE_COMMITS=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_lane.v bol_lane_formal.sv
one_round: read_slang -G ONE_ROUND=1 --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_lane.v bol_lane_formal.sv
free_round: read_slang --top bol_lane_formal bol_ram_sp.v bol_code_tables.v bol_tracker.v bol_score_engine.v bol_selector.v bol_hash_set_abstract.sv bol_collector_walk.v bol_collector_dispatch.v bol_collector.v bol_commit.v bol_term_ctrl.v bol_lane.v bol_lane_formal.sv
hierarchy -top bol_lane_formal
proc
flatten
# Keep only SPEC-INV-3 in its own task, and the points each cover task
# is meant to reach
prove_inv3: chformal -assert -remove c:* c:scored_once %d
cover: chformal -cover -remove c:second_commit c:rescore_after_second
cover_commits: chformal -cover -remove c:sweep_fallback c:deadline_stop
setundef -undriven -anyseq
opt -full
wreduce
peepopt
opt -fast
# Map the table RAMs and the rank table ROMs of the engine to flops and
# logic. The prove tasks lower to gates for the AIGER writer, which takes no
# x, so every undefined bit is freed, and a free value covers whatever the x
# stands for.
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
rtl/bol_lane.v
dv/formal/bol_hash_set_abstract.sv
dv/formal/bol_lane_formal.sv
