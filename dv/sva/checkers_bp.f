-F checkers.f
bol_bp_chk.sv
bol_bp_tables_chk.sv
bol_bp_check_chk.sv
bol_class_store_chk.sv
bol_readout_chk.sv
bol_bp_cover_chk.sv
bol_term_bp_cover_chk.sv
