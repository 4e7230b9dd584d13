+incdir+.
bol_ram_sp.v
bol_fifo.v
bol_host_regs_access.v
bol_host_regs_file.v
bol_host_regs_control.v
bol_host_regs_events.v
bol_host_regs.v
bol_syn_ingest.v
bol_table_loader_burst.v
bol_table_loader_assemble.v
bol_table_loader_limits.v
bol_table_loader_write.v
bol_table_loader_commit.v
bol_table_loader.v
bol_ext_word_check.v
bol_code_tables.v
bol_tracker.v
bol_score_engine.v
bol_selector.v
bol_hash_set.v
bol_collector_walk.v
bol_collector_dispatch.v
bol_collector.v
bol_commit.v
bol_term_ctrl.v
bol_lane.v
bol_lane_border.v
bol_lane_link.v
bol_cor_output.v
bol_top.v
