-F bol_lean.f
-F bol_bp.f
bol_bp_check.v
bol_readout_lane.v
bol_readout.v
