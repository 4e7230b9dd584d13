// Functional cover points of the BP unit

// BP run ends
module bol_bp_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic bp_off,
    input logic converged,
    input logic iteration_limit,
    input logic reserve_cut_before_first,
    input logic reserve_cut,
    input logic schedule_fault
);

  cp_bp_off_by_register :
  cover property (@(posedge clk) disable iff (!rst_n) bp_off);

  cp_bp_converged :
  cover property (@(posedge clk) disable iff (!rst_n) converged);

  cp_bp_iteration_limit :
  cover property (@(posedge clk) disable iff (!rst_n) iteration_limit);

  cp_bp_reserve_cut_before_first :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_cut_before_first);

  cp_bp_reserve_cut :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_cut);

  cp_bp_schedule_fault :
  cover property (@(posedge clk) disable iff (!rst_n) schedule_fault);

endmodule

bind bol_bp bol_bp_cover_chk u_bp_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bp_off(state_reg == STATE_IDLE && start && !bp_enabled),
    .converged(state_reg == STATE_DECIDE && !fault_reg && ran_any && converged),
    .iteration_limit(state_reg == STATE_DECIDE && !fault_reg && ran_any && !converged &&
                     limit_reached),
    .reserve_cut_before_first(state_reg == STATE_DECIDE && !fault_reg && !ran_any && !start_allowed),
    .reserve_cut(state_reg == STATE_DECIDE && !fault_reg && ran_any && !converged && !limit_reached &&
                 !start_allowed),
    .schedule_fault(state_reg == STATE_DRAIN && state_next == STATE_DECIDE && store_fault)
);
