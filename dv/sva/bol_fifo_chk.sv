// FIFO checker

module bol_fifo_chk #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer FREE_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic full,
    input logic [FREE_W-1:0] free,
    input logic pop,
    input logic [WIDTH-1:0] pop_data,
    input logic empty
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

  logic [WIDTH-1:0] model_entry[DEPTH];
  int unsigned model_head;
  int unsigned model_tail;
  int unsigned model_count;

  wire push_accept = push && !full;
  wire pop_accept = pop && !empty;

  // Track reference queue
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      model_head  <= 0;
      model_tail  <= 0;
      model_count <= 0;
    end else begin
      if (push_accept) begin
        model_entry[model_tail] <= push_data;
        model_tail <= (model_tail + 1) % DEPTH;
      end
      if (pop_accept) begin
        model_head <= (model_head + 1) % DEPTH;
      end
      model_count <= model_count + 32'(push_accept) - 32'(pop_accept);
    end
  end

  // Forbid overflow and underflow
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(push && full))
  else $error("%m: push while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(pop && empty))
  else $error("%m: pop while empty");

  // Match flags to the reference count
  free_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(free) == DEPTH - model_count)
  else $error("%m: free is %0d, reference holds %0d entries", free, model_count);

  full_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) full == (model_count == DEPTH))
  else $error("%m: full is %0b with %0d entries", full, model_count);

  empty_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) empty == (model_count == 0))
  else $error("%m: empty is %0b with %0d entries", empty, model_count);

  // Match head data
  head_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !empty |-> pop_data == model_entry[model_head])
  else $error("%m: head data differs from the reference");

endmodule

bind bol_fifo bol_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .full(full),
    .free(free),
    .pop(pop),
    .pop_data(pop_data),
    .empty(empty)
);
