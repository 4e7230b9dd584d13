# Tracker, first invariant in window form, unbounded
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top bol_tracker_formal bol_tracker.v bol_tracker_formal.sv
prep -top bol_tracker_formal

[files]
rtl/bol_defs.vh
rtl/bol_tracker.v
dv/formal/bol_tracker_formal.sv
