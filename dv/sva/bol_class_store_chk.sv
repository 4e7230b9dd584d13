// Class store checker

module bol_class_store_chk #(
    parameter int MAX_GENS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic soft_valid,
    input logic soft_buffer,
    input logic [5:0] soft_index,
    input logic [63:0] soft_data,
    input logic copy_start,
    input logic copy_buffer,
    input logic beat_valid,
    input logic beat_buffer,
    input logic wait_valid,
    input logic wait_buffer,
    input logic copy_valid,
    input logic copy_read_buffer,
    input logic [MAX_GENS*4-1:0] classes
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

  localparam int SlotW = MAX_GENS * 4;
  localparam int Delay = 3;

  // Shadow fill slots, written as each beat arrives
  // Only classes written since reset are compared, since the store's flops
  // start from arbitrary values.
  logic [SlotW-1:0] shadow[2];
  logic [SlotW-1:0] known[2];
  logic [SlotW-1:0] shadow_next[2];
  logic [SlotW-1:0] known_next[2];

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      shadow_next[buffer] = shadow[buffer];
      known_next[buffer]  = known[buffer];
    end
    if (soft_valid) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (int'(soft_index) * 16 + lane < MAX_GENS) begin
          shadow_next[soft_buffer][(int'(soft_index)*16+lane)*4+:4] = soft_data[lane*4+:4];
          known_next[soft_buffer][(int'(soft_index)*16+lane)*4+:4]  = 4'hF;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known[0] <= '0;
      known[1] <= '0;
    end else begin
      shadow <= shadow_next;
      known  <= known_next;
    end
  end

  // Expected decode slot of each start, beat of the start cycle included
  logic [Delay-1:0] expect_valid;
  logic [SlotW-1:0] expect_slot[Delay];
  logic [SlotW-1:0] expect_known[Delay];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[Delay-2:0], copy_start};
      expect_slot[0] <= shadow_next[copy_buffer];
      expect_known[0] <= known_next[copy_buffer];
      for (int stage = 1; stage < Delay; stage++) begin
        expect_slot[stage]  <= expect_slot[stage-1];
        expect_known[stage] <= expect_known[stage-1];
      end
    end
  end

  // Every class of the started buffer written up to the start is copied
  a_copy_equals_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   expect_valid[Delay-1] |->
                   ((classes ^ expect_slot[Delay-1]) & expect_known[Delay-1]) == '0)
  else $error("%m: decode slot differs from the started buffer's classes");

  // Busy from the cycle after a start until its copy
  a_copy_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   wait_valid == expect_valid[0] && copy_valid == expect_valid[1])
  else $error("%m: copy stages out of step with the starts");

  // No write for the started buffer left behind the copy
  a_no_write_left_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   copy_valid |-> !(beat_valid && beat_buffer == copy_read_buffer))
  else $error("%m: soft beat for buffer %0d still in flight at its copy", copy_read_buffer);

  a_no_beat_before_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   !(wait_valid && soft_valid && soft_buffer == wait_buffer) &&
                   !(copy_valid && soft_valid && soft_buffer == copy_read_buffer))
  else $error("%m: soft beat for a started buffer between its start and its copy");

  // Copies from each buffer
  cp_copy_buffer0 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) copy_valid && !copy_read_buffer);

  cp_copy_buffer1 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) copy_valid && copy_read_buffer);

  // A beat of the started buffer still registered, not yet in its fill slot,
  // at the start or in the wait cycle after it
  cp_beat_caught_by_copy :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                  beat_valid && ((copy_start && beat_buffer == copy_buffer) ||
                                 (wait_valid && beat_buffer == wait_buffer)));

endmodule

bind bol_class_store bol_class_store_chk #(
    .MAX_GENS(MAX_GENS)
) u_class_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_valid(soft_valid),
    .soft_buffer(soft_buffer),
    .soft_index(soft_index),
    .soft_data(soft_data),
    .copy_start(copy_start),
    .copy_buffer(copy_buffer),
    .beat_valid(beat_valid_reg),
    .beat_buffer(beat_buffer_reg),
    .wait_valid(wait_valid_reg),
    .wait_buffer(wait_buffer_reg),
    .copy_valid(copy_valid_reg),
    .copy_read_buffer(copy_buffer_reg),
    .classes(classes)
);
