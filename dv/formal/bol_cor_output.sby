# Correction output order
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bol_cor_output_formal bol_fifo.v bol_cor_output.v bol_cor_output_formal.sv
prep -top bol_cor_output_formal

[files]
rtl/bol_defs.vh
rtl/bol_fifo.v
rtl/bol_cor_output.v
dv/formal/bol_cor_output_formal.sv
