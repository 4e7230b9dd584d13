// Functional cover points of BP and the readout at the lane

// Round ends after BP and in readouts
module bol_term_bp_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic bp_fault_stop,
    input logic seed_cut_stop,
    input logic converged_after_seed,
    input logic flip_cap_after_seed,
    input logic readout_round,
    input logic readout_limit_stop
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

  cp_bp_fault_stop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bp_fault_stop);

  cp_seed_cut_stop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) seed_cut_stop);

  cp_converged_after_seed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) converged_after_seed);

  cp_flip_cap_after_seed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) flip_cap_after_seed);

  cp_readout_round :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) readout_round);

  cp_readout_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) readout_limit_stop);

endmodule

bind bol_term_ctrl bol_term_bp_cover_chk u_term_bp_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bp_fault_stop(state_reg == STATE_BP && bp_done && bp_fault),
    .seed_cut_stop(state_reg == STATE_BP && bp_done && !bp_fault && bp_seed_cut),
    .converged_after_seed(state_reg == STATE_SEEDED && !track_busy && track_zero),
    .flip_cap_after_seed(state_reg == STATE_SEEDED && !track_busy && !track_zero &&
                         flip_cap_reg == '0),
    .readout_round(state_reg == STATE_IDLE && round_accept && round_kind == BOL_ROUND_READOUT),
    .readout_limit_stop(state_reg != STATE_STOP && state_reg != STATE_CLEAR &&
                        state_reg != STATE_STATUS &&
                        (state_next == STATE_STOP || state_next == STATE_STATUS) &&
                        stop_code_next == BOL_STOP_READOUT_LIMIT)
);
