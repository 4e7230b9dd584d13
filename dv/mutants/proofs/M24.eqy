# Host register file and table loader with the verdict's reset value mutated

# The verdict is read only in the cycle of its strobe, so neither is compared
[gold]
read_verilog -I @GOLD@ @GOLD@/bol_host_regs_access.v @GOLD@/bol_host_regs_file.v @GOLD@/bol_host_regs_control.v @GOLD@/bol_host_regs_events.v @GOLD@/bol_host_regs.v @GOLD@/bol_table_loader_burst.v @GOLD@/bol_table_loader_assemble.v @GOLD@/bol_table_loader_limits.v @GOLD@/bol_table_loader_write.v @GOLD@/bol_table_loader_commit.v @GOLD@/bol_table_loader.v @GOLD@/bol_ext_word_check.v @PROOFS@/host_loader_pair.v
chparam -set MAX_QUBITS @MAX_QUBITS@ -set MAX_GENS @MAX_GENS@ -set NUM_ENGINES @NUM_ENGINES@ host_loader_pair
prep -top host_loader_pair
flatten
memory_map
opt_clean

[gate]
read_verilog -I @GATE@ @GATE@/bol_host_regs_access.v @GATE@/bol_host_regs_file.v @GATE@/bol_host_regs_control.v @GATE@/bol_host_regs_events.v @GATE@/bol_host_regs.v @GATE@/bol_table_loader_burst.v @GATE@/bol_table_loader_assemble.v @GATE@/bol_table_loader_limits.v @GATE@/bol_table_loader_write.v @GATE@/bol_table_loader_commit.v @GATE@/bol_table_loader.v @GATE@/bol_ext_word_check.v @PROOFS@/host_loader_pair.v
chparam -set MAX_QUBITS @MAX_QUBITS@ -set MAX_GENS @MAX_GENS@ -set NUM_ENGINES @NUM_ENGINES@ host_loader_pair
prep -top host_loader_pair
flatten
memory_map
opt_clean

[match *]
gold-nomatch u_table_loader.commit_violation*
gate-nomatch u_table_loader.commit_violation*
gold-nomatch u_table_loader.u_commit.commit_violation*
gate-nomatch u_table_loader.u_commit.commit_violation*
gold-nomatch u_host_regs.commit_violation
gate-nomatch u_host_regs.commit_violation
gold-nomatch u_host_regs.u_control.commit_violation
gate-nomatch u_host_regs.u_control.commit_violation
gold-nomatch commit_violation
gate-nomatch commit_violation
gold-nomatch u_table_loader.commit_done*
gate-nomatch u_table_loader.commit_done*
gold-nomatch u_table_loader.u_commit.commit_done*
gate-nomatch u_table_loader.u_commit.commit_done*
gold-nomatch u_host_regs.commit_done
gate-nomatch u_host_regs.commit_done
gold-nomatch u_host_regs.u_control.commit_done
gate-nomatch u_host_regs.u_control.commit_done
gold-nomatch commit_done
gate-nomatch commit_done

[strategy sat]
use sat
depth 4
