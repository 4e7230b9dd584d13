+incdir+.
bol_axis_chk.sv
bol_fifo_chk.sv
bol_cor_output_chk.sv
bol_top_chk.sv
bol_host_regs_chk.sv
bol_syn_ingest_chk.sv
bol_table_loader_chk.sv
bol_code_tables_chk.sv
bol_selector_chk.sv
bol_selector_formal_chk.sv
bol_score_engine_chk.sv
bol_commit_chk.sv
bol_tracker_chk.sv
bol_collector_chk.sv
bol_lane_chk.sv
bol_lane_border_chk.sv
bol_lane_link_chk.sv
bol_term_ctrl_chk.sv
bol_cover_chk.sv
bol_hash_set_formal_chk.sv
bol_cor_output_formal_chk.sv
bol_lane_formal_chk.sv
