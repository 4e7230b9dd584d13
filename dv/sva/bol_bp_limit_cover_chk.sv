// Functional cover points of the class fetch

// Classes fetched by the check processors
module bol_bp_limit_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic class_valid,
    input logic [3:0] class_value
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

  cp_class0_fetched :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_valid && class_value == 4'd0);

  cp_class15_fetched :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_valid && class_value == 4'd15);

endmodule

bind bol_bp_proc_limit bol_bp_limit_cover_chk u_bp_limit_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .class_valid(first_class_reg),
    .class_value(class_reg)
);
