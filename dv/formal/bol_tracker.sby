# Tracker, first invariant in window form and the count of checks with
# score +1, unbounded
[options]
mode prove
depth 4

[engines]
# Bitwuzla finishes this job in about 30 s on one core and yices in about
# three minutes, nearly all of it in the count's induction step.
smtbmc bitwuzla

[script]
read_slang --top bol_tracker_formal bol_tracker.v bol_tracker_formal.sv
prep -top bol_tracker_formal

[files]
rtl/bol_defs.vh
rtl/bol_tracker.v
dv/formal/bol_tracker_formal.sv
