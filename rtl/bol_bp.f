+incdir+.
bol_bp_proc_extrinsic.v
bol_bp_proc_minima.v
bol_bp_proc_limit.v
bol_class_store.v
bol_bp_proc_state.v
bol_bp_proc_writeback.v
bol_bp_proc.v
bol_bp_store.v
bol_bp_tables.v
bol_bp_seed.v
bol_bp.v
