-F bol_lean.f
-F bol_bp.f
bol_bp_check.v
