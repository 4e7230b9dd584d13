# Hash set, every generator stored once and queued once per clear
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bol_hash_set_formal bol_hash_set.v bol_hash_set_formal.sv
prep -top bol_hash_set_formal
flatten
opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_hash_set.v
dv/formal/bol_hash_set_formal.sv
