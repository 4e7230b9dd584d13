// Table loader entry assembly

module bol_table_loader_assemble (
    clk,
    rst_n,
    clear_start,
    beat_take,
    beat_lane,
    beat_table,
    beat_sub,
    beat_index,
    beat_word,
    beat_last_word,
    beat_data,
    entry_valid,
    entry_order,
    entry_lane,
    entry_table,
    entry_sub,
    entry_index,
    entry_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;
  localparam integer WORD_W = BOL_TBL_GEN_WORDS_LOG2;

  input wire clk;
  input wire rst_n;
  input wire clear_start;
  input wire beat_take;
  input wire beat_lane;
  input wire [2-1:0] beat_table;
  input wire [2-1:0] beat_sub;
  input wire [INDEX_W-1:0] beat_index;
  input wire [WORD_W-1:0] beat_word;
  input wire [WORD_W-1:0] beat_last_word;
  input wire [64-1:0] beat_data;
  output wire entry_valid;
  output wire entry_order;
  output wire entry_lane;
  output wire [2-1:0] entry_table;
  output wire [2-1:0] entry_sub;
  output wire [INDEX_W-1:0] entry_index;
  output wire [BOL_ENTRY_W-1:0] entry_data;

  // Staging entry
  reg stage_valid_reg;
  reg stage_lane_reg;
  reg [1:0] stage_table_reg;
  reg [INDEX_W-1:0] stage_index_reg;
  reg [WORD_W-1:0] stage_word_reg;
  reg [BOL_ENTRY_W-1:0] stage_data_reg;
  reg [BOL_ENTRY_W-1:0] stage_data_next;

  // Completed entry
  reg p1_valid_reg;
  reg p1_order_reg;
  reg p1_lane_reg;
  reg [1:0] p1_table_reg;
  reg [1:0] p1_sub_reg;
  reg [INDEX_W-1:0] p1_index_reg;
  reg [BOL_ENTRY_W-1:0] p1_data_reg;

  // Place beat in entry order
  wire beat_first = beat_word == {WORD_W{1'b0}};
  wire beat_next = stage_valid_reg && (stage_lane_reg == beat_lane) &&
      (stage_table_reg == beat_table) && (stage_index_reg == beat_index) &&
      (stage_word_reg == beat_word);
  wire beat_fits = beat_first || beat_next;
  wire beat_complete = beat_take && beat_fits && (beat_word == beat_last_word);
  wire beat_order_bad = beat_take && !beat_fits;

  // Merge beat into staging entry
  integer merge_slot;
  integer merge_word;
  always @* begin
    stage_data_next = stage_data_reg;
    case (beat_table)
      BOL_TABLE_GEN: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_WEIGHT_W] = beat_data[0+:BOL_WEIGHT_W];
          stage_data_next[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] = beat_data[8+:BOL_ADJ_COUNT_W];
        end
        for (merge_word = 1; merge_word <= 2; merge_word = merge_word + 1) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*(4*(merge_word-1)+merge_slot)+:BOL_QUBIT_W] =
                  beat_data[16*merge_slot+:BOL_QUBIT_W];
            end
          end
        end
        for (merge_word = 3; merge_word <= BOL_TBL_GEN_LAST_WORD; merge_word = merge_word + 1) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 2; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*(2*(merge_word-3)+merge_slot)+:BOL_ADJ_SLOT_W] = {
                beat_data[32*merge_slot+16+:BOL_MASK_W], beat_data[32*merge_slot+:BOL_CHECK_W]
              };
            end
          end
        end
      end
      BOL_TABLE_CHECK: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_CHECK_GENS_W] = beat_data[0+:BOL_CHECK_GENS_W];
        end
        for (
            merge_word = 1; merge_word <= BOL_TBL_CHECK_LAST_WORD; merge_word = merge_word + 1
        ) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_C2G_GEN_LSB+BOL_GEN_W*(4*(merge_word-1)+merge_slot)+:BOL_GEN_W] =
                  beat_data[16*merge_slot+:BOL_GEN_W];
            end
          end
        end
      end
      BOL_TABLE_QUBIT: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_QUBIT_CHECKS_W] = beat_data[0+:BOL_QUBIT_CHECKS_W];
        end
        for (
            merge_word = 1; merge_word <= BOL_TBL_QUBIT_LAST_WORD; merge_word = merge_word + 1
        ) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_Q2C_CHECK_LSB+BOL_CHECK_W*(4*(merge_word-1)+merge_slot)+:BOL_CHECK_W] =
                  beat_data[16*merge_slot+:BOL_CHECK_W];
            end
          end
        end
      end
      default: begin
        stage_data_next = {{(BOL_ENTRY_W - BOL_BP_WORD_W) {1'b0}}, beat_data};
      end
    endcase
  end

  // Assemble entry
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      stage_valid_reg <= 1'b0;
      stage_lane_reg  <= 1'b0;
      stage_table_reg <= BOL_TABLE_GEN;
      stage_index_reg <= {INDEX_W{1'b0}};
      stage_word_reg  <= {WORD_W{1'b0}};
    end else if (beat_take) begin
      if (beat_order_bad || beat_complete) begin
        stage_valid_reg <= 1'b0;
      end else begin
        stage_valid_reg <= 1'b1;
        stage_lane_reg  <= beat_lane;
        stage_table_reg <= beat_table;
        stage_index_reg <= beat_index;
        stage_word_reg  <= beat_word + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      stage_data_reg <= stage_data_next;
    end
  end

  // Hand completed entry to checks
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      p1_valid_reg <= 1'b0;
      p1_order_reg <= 1'b0;
      p1_lane_reg  <= 1'b0;
      p1_table_reg <= BOL_TABLE_GEN;
      p1_sub_reg   <= BOL_SUB_PLACEMENT;
      p1_index_reg <= {INDEX_W{1'b0}};
    end else begin
      p1_valid_reg <= beat_complete || beat_order_bad;
      p1_order_reg <= beat_order_bad;
      p1_lane_reg  <= beat_lane;
      p1_table_reg <= beat_table;
      p1_sub_reg   <= beat_sub;
      p1_index_reg <= beat_index;
    end
  end

  always @(posedge clk) begin
    if (beat_complete) begin
      p1_data_reg <= stage_data_next;
    end
  end

  assign entry_valid = p1_valid_reg;
  assign entry_order = p1_order_reg;
  assign entry_lane  = p1_lane_reg;
  assign entry_table = p1_table_reg;
  assign entry_sub   = p1_sub_reg;
  assign entry_index = p1_index_reg;
  assign entry_data  = p1_data_reg;

endmodule
