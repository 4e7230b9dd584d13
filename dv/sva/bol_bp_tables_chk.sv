// BP tables checker

module bol_bp_tables_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic staged_write,
    input logic clear,
    input logic clear_busy,
    input logic sched_rd_en,
    input logic place_rd_en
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

  wire any_read = sched_rd_en || place_rd_en;

  // Reads wait for every write and for the clear
  a_no_read_clearing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear || clear_busy |-> !any_read)
  else $error("%m: BP table read during the load clear");

  a_no_read_staged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_valid || staged_write |-> !any_read)
  else $error("%m: BP table read before a write has landed");

  a_no_write_clearing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear_busy |-> !wr_valid)
  else $error("%m: BP table write during the load clear");

endmodule

bind bol_bp_tables bol_bp_tables_chk u_bp_tables_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .staged_write(in_valid_reg || (|sched_write_bits) || place_write_reg),
    .clear(clear),
    .clear_busy(clear_busy),
    .sched_rd_en(sched_rd_en),
    .place_rd_en(place_rd_en)
);
