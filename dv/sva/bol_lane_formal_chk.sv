// Lane progress checker

module bol_lane_formal_chk #(
    parameter integer PROGRESS_BOUND = 16
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,
    input logic sel_start,
    input logic expired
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

  // Cycles since the collector finished the epoch
  logic selection_due;
  logic [4:0] selection_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || sel_start || expired) begin
      selection_due  <= 1'b0;
      selection_wait <= '0;
    end else if (sweep_done) begin
      selection_due  <= 1'b1;
      selection_wait <= '0;
    end else if (selection_due && selection_wait != '1) begin
      selection_wait <= selection_wait + 1'b1;
    end
  end

  // A selection follows within the bound unless the deadline has expired
  a_selection_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      selection_due |-> selection_wait < 5'(PROGRESS_BOUND))
  else $error("%m: no selection %0d cycles after the collector finished", selection_wait);

endmodule

bind bol_lane bol_lane_formal_chk u_lane_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .sel_start(sel_start),
    .expired(expired)
);
