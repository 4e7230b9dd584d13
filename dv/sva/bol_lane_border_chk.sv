// Lane border checker

module bol_lane_border_chk #(
    parameter integer ROOM_W = 6,
    parameter integer FIFO_DEPTH = 36
) (
    input logic clk,
    input logic rst_n,
    input logic [ROOM_W-1:0] credits,
    input logic push,
    input logic release_credit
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

  // The count never passes the FIFO's depth or wraps below zero
  credits_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credits <= ROOM_W'(FIFO_DEPTH))
  else $error("%m: %0d credits, more than the FIFO's %0d entries", credits, FIFO_DEPTH);

  no_push_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> credits != '0)
  else $error("%m: beat pushed with no credit left");

  no_release_at_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_credit && !push |-> credits != ROOM_W'(FIFO_DEPTH))
  else $error("%m: credit returned with every entry already free");

  cp_credits_spent :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) credits == '0);

endmodule

bind bol_lane_border bol_lane_border_chk #(
    .ROOM_W(BOL_COR_ROOM_W),
    .FIFO_DEPTH(BOL_COR_FIFO_DEPTH)
) u_lane_border_chk (
    .clk(clk),
    .rst_n(lane_rst_n_reg),
    .credits(credits_reg),
    .push(lane_cor_push),
    .release_credit(cor_release_reg)
);
