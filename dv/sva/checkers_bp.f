-F checkers.f
bol_bp_chk.sv
bol_bp_check_chk.sv
bol_readout_chk.sv
bol_cover_bp_chk.sv
