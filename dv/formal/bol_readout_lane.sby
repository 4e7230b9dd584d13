# Readout toggle queue never overflows
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bol_readout_lane_formal bol_ram_sp.v bol_fifo.v bol_readout_lane.v bol_readout_lane_formal.sv
prep -top bol_readout_lane_formal
flatten
memory_map -formal
opt -fast
setundef -anyseq

[files]
rtl/bol_defs.vh
rtl/bol_ram_sp.v
rtl/bol_fifo.v
rtl/bol_readout_lane.v
dv/formal/bol_readout_lane_formal.sv
