// Table loader write buses

module bol_table_loader_write (
    clk,
    rst_n,
    clear_start,
    checked_valid,
    checked_write,
    checked_lane,
    checked_table,
    checked_sub,
    checked_index,
    checked_data,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    ext_wr_valid,
    ext_wr_lane,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    writes_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;

  // Register stages of the write bus inside every table, which the code,
  // BP and readout tables all have, before a write reaches the RAMs
  localparam integer TABLE_STAGES = 2;

  input wire clk;
  input wire rst_n;
  input wire clear_start;
  input wire checked_valid;
  input wire checked_write;
  input wire checked_lane;
  input wire [2-1:0] checked_table;
  input wire [2-1:0] checked_sub;
  input wire [INDEX_W-1:0] checked_index;
  input wire [BOL_ENTRY_W-1:0] checked_data;
  output wire [2-1:0] tbl_wr_valid;
  output wire [2-1:0] tbl_wr_table;
  output wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  output wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  output wire ext_wr_valid;
  output wire ext_wr_lane;
  output wire [2-1:0] ext_wr_sub;
  output wire [INDEX_W-1:0] ext_wr_index;
  output wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  output wire writes_pending;

  // Table write bus
  reg [1:0] wr_valid_reg;
  reg [1:0] wr_table_reg;
  reg [BOL_QUBIT_W-1:0] wr_index_reg;
  reg [BOL_ENTRY_W-1:0] wr_data_reg;
  reg ext_valid_reg;
  reg ext_lane_reg;
  reg [1:0] ext_sub_reg;
  reg [INDEX_W-1:0] ext_index_reg;
  reg [BOL_BP_WORD_W-1:0] ext_data_reg;

  wire checked_ext = checked_table == BOL_TABLE_EXTENDED;

  // Drive table write bus
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      wr_valid_reg <= 2'b00;
      wr_table_reg <= BOL_TABLE_GEN;
      wr_index_reg <= {BOL_QUBIT_W{1'b0}};
    end else begin
      wr_valid_reg <= {
        checked_write && !checked_ext && checked_lane,
        checked_write && !checked_ext && !checked_lane
      };
      wr_table_reg <= checked_table;
      wr_index_reg <= checked_index[BOL_QUBIT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (checked_valid) begin
      wr_data_reg <= checked_data;
    end
  end

  assign tbl_wr_valid = wr_valid_reg;
  assign tbl_wr_table = wr_table_reg;
  assign tbl_wr_index = wr_index_reg;
  assign tbl_wr_data  = wr_data_reg;

  // Drive extended table write bus
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      ext_valid_reg <= 1'b0;
      ext_lane_reg  <= 1'b0;
      ext_sub_reg   <= BOL_SUB_PLACEMENT;
      ext_index_reg <= {INDEX_W{1'b0}};
    end else begin
      ext_valid_reg <= checked_write && checked_ext;
      ext_lane_reg  <= checked_lane;
      ext_sub_reg   <= checked_sub;
      ext_index_reg <= checked_index;
    end
  end

  always @(posedge clk) begin
    if (checked_valid) begin
      ext_data_reg <= checked_data[0+:BOL_BP_WORD_W];
    end
  end

  assign ext_wr_valid = ext_valid_reg;
  assign ext_wr_lane  = ext_lane_reg;
  assign ext_wr_sub   = ext_sub_reg;
  assign ext_wr_index = ext_index_reg;
  assign ext_wr_data  = ext_data_reg;

  // Track writes still on their way to the RAMs
  reg [TABLE_STAGES-1:0] stage_busy_reg;
  wire bus_busy = (|wr_valid_reg) || ext_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      stage_busy_reg <= {TABLE_STAGES{1'b0}};
    end else begin
      stage_busy_reg <= {stage_busy_reg[TABLE_STAGES-2:0], bus_busy};
    end
  end

  assign writes_pending = bus_busy || (|stage_busy_reg);

endmodule
