# Commit and tracker, a commit toggles exactly its subset's frame bits and
# the checks that its adjacency entry says they cover
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top bol_commit_formal bol_commit.v bol_tracker.v bol_commit_formal.sv
prep -top bol_commit_formal
flatten
opt -full
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_commit.v
rtl/bol_tracker.v
dv/formal/bol_commit_formal.sv
