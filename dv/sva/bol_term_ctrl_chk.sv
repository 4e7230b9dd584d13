// Lane round control checker

// The idle flag comes from a register loaded with a forecast of the next
// cycle's clean state. A flag that is late costs a round start a cycle, and
// one that is early lets the top start one lane while the other holds back,
// so the flag must equal the lane's clean state in every cycle.
module bol_term_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic lane_clean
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

  a_idle_is_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) idle == lane_clean)
  else $error("%m: idle flag %0d while the lane's clean state is %0d", idle, lane_clean);

endmodule

bind bol_term_ctrl bol_term_ctrl_chk u_term_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .lane_clean(lane_clean)
);
