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

  // Hold the checks off until reset has been seen
  // The block's resets pass through registers, which hold arbitrary values
  // before the first clock edges.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  cp_bp_off_by_register :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bp_off);

  cp_bp_converged :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) converged);

  cp_bp_iteration_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) iteration_limit);

  cp_bp_reserve_cut_before_first :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) reserve_cut_before_first);

  cp_bp_reserve_cut :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) reserve_cut);

  cp_bp_schedule_fault :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) schedule_fault);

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
