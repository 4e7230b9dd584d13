# Scoring engine, best subset and its rank for any weight-4 entry and any
# score bits
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang --top bol_score_engine_formal bol_score_engine.v bol_score_engine_formal.sv
prep -top bol_score_engine_formal
flatten
opt -full
memory_map -formal
opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_rank_table.vh
rtl/bol_score_engine.v
dv/sva/bol_rank_inverse.vh
dv/formal/bol_score_engine_formal.sv
