// Reliability class store

module bol_class_store (
    clk,
    rst_n,
    soft_valid,
    soft_buffer,
    soft_index,
    soft_data,
    copy_start,
    copy_buffer,
    copy_busy,
    classes
);

  parameter integer MAX_GENS = 1024;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLASS_W = BOL_CLASS_W;
  localparam integer PER_BEAT = BOL_CLASSES_PER_BEAT;
  localparam integer SLOT_W = MAX_GENS * CLASS_W;
  localparam integer BEAT_W = PER_BEAT * CLASS_W;

  input wire clk;
  input wire rst_n;
  input wire soft_valid;
  input wire soft_buffer;
  input wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  input wire [BOL_AXIS_W-1:0] soft_data;
  input wire copy_start;
  input wire copy_buffer;
  output wire copy_busy;
  output wire [SLOT_W-1:0] classes;

  genvar check;

  // Register the soft beat
  reg beat_valid_reg;
  reg beat_buffer_reg;
  reg [BOL_SOFT_INDEX_W-1:0] beat_index_reg;
  reg [BEAT_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= soft_valid;
    end
  end

  always @(posedge clk) begin
    if (soft_valid) begin
      beat_buffer_reg <= soft_buffer;
      beat_index_reg  <= soft_index;
      beat_data_reg   <= soft_data[BEAT_W-1:0];
    end
  end

  // Write the beat's sixteen classes into its fill slot
  reg [SLOT_W-1:0] fill0_reg;
  reg [SLOT_W-1:0] fill1_reg;

  generate
    for (check = 0; check < MAX_GENS; check = check + 1) begin : g_fill
      localparam integer BEAT = check / PER_BEAT;
      localparam integer LANE = check % PER_BEAT;
      localparam [BOL_SOFT_INDEX_W-1:0] INDEX = BEAT[BOL_SOFT_INDEX_W-1:0];

      wire hit = beat_valid_reg && beat_index_reg == INDEX;

      always @(posedge clk) begin
        if (hit && !beat_buffer_reg) begin
          fill0_reg[check*CLASS_W+:CLASS_W] <= beat_data_reg[LANE*CLASS_W+:CLASS_W];
        end
        if (hit && beat_buffer_reg) begin
          fill1_reg[check*CLASS_W+:CLASS_W] <= beat_data_reg[LANE*CLASS_W+:CLASS_W];
        end
      end
    end
  endgenerate

  // Copy the started buffer's fill slot into the decode slot
  // The copy waits two cycles, so that a beat of the round that reached the
  // store with the start, or one cycle before it, is written first. The
  // next frame into that buffer delivers no beat in those cycles.
  reg wait_valid_reg;
  reg wait_buffer_reg;
  reg copy_valid_reg;
  reg copy_buffer_reg;
  reg [SLOT_W-1:0] decode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
      copy_valid_reg <= 1'b0;
    end else begin
      wait_valid_reg <= copy_start;
      copy_valid_reg <= wait_valid_reg;
    end
  end

  always @(posedge clk) begin
    wait_buffer_reg <= copy_buffer;
    copy_buffer_reg <= wait_buffer_reg;
    if (copy_valid_reg) begin
      decode_reg <= copy_buffer_reg ? fill1_reg : fill0_reg;
    end
  end

  assign copy_busy = wait_valid_reg || copy_valid_reg;
  assign classes   = decode_reg;

endmodule
