// Lane stand-in for the soft ordering proof

// Same ports as the lane. It holds the class store alone and starts its copy
// on a DECODE round whose latched soft flag is set, with the round's buffer,
// as the lane's soft interface fixes. Every output is tied off.
module bol_lane (
    clk,
    rst_n,
    num_qubits,
    num_gens,
    num_checks,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    tbl_clear,
    tbl_clear_busy,
    frame_clear,
    round_start,
    round_kind,
    round_window,
    round_number,
    round_params,
    round_elapsed,
    round_syndrome,
    round_buffer,
    soft_valid,
    soft_buffer,
    soft_index,
    soft_data,
    idle,
    cor_push,
    cor_beat,
    cor_kind,
    cor_room,
    ev_deadline_stop,
    bp_beats,
    ext_wr_valid,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry,
    ev_bp_fault,
    walk_rd_en,
    walk_rd_row,
    walk_rd_data,
    frame_bits,
    frame_syndrome_bits,
    tog_out_valid,
    tog_out_qubits,
    tog_out_qubit_mask,
    ev_readout_limit
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;

  `include "bol_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] num_gens;
  input wire [BOL_NG_W-1:0] num_checks;
  input wire tbl_wr_valid;
  input wire [2-1:0] tbl_wr_table;
  input wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  input wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  input wire tbl_clear;
  output wire tbl_clear_busy;
  input wire frame_clear;
  input wire round_start;
  input wire [2-1:0] round_kind;
  input wire round_window;
  input wire [BOL_ROUND_W-1:0] round_number;
  input wire [BOL_PARAMS_W-1:0] round_params;
  input wire [BOL_CYCLES_W-1:0] round_elapsed;
  input wire [MAX_GENS-1:0] round_syndrome;
  input wire round_buffer;
  input wire soft_valid;
  input wire soft_buffer;
  input wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  input wire [BOL_AXIS_W-1:0] soft_data;
  output wire idle;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire [2-1:0] cor_kind;
  input wire [BOL_COR_ROOM_W-1:0] cor_room;
  output wire ev_deadline_stop;
  input wire [BOL_BP_BEATS_W-1:0] bp_beats;
  input wire ext_wr_valid;
  input wire [2-1:0] ext_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  input wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  input wire chk_start;
  output wire chk_done;
  output wire chk_violation_valid;
  output wire [4-1:0] chk_violation_kind;
  output wire [4-1:0] chk_violation_detail;
  output wire [BOL_VREG_ENTRY_W-1:0] chk_violation_entry;
  output wire ev_bp_fault;
  input wire walk_rd_en;
  input wire [BOL_QUBIT_W-BOL_READOUT_BANK_W-1:0] walk_rd_row;
  output wire [BOL_READOUT_BANKS*BOL_Q2C_W-1:0] walk_rd_data;
  output wire [MAX_QUBITS-1:0] frame_bits;
  output wire [MAX_GENS-1:0] frame_syndrome_bits;
  output wire tog_out_valid;
  output wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_out_qubits;
  output wire [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask;
  output wire ev_readout_limit;

  // Start the copy on a soft DECODE round
  wire copy_start = round_start && round_kind == BOL_ROUND_DECODE &&
      round_params[BOL_PRM_SOFT_BIT];
  wire copy_busy;
  wire [MAX_GENS*BOL_CLASS_W-1:0] classes;

  bol_class_store #(
      .MAX_GENS(MAX_GENS)
  ) u_class_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_valid (soft_valid),
      .soft_buffer(soft_buffer),
      .soft_index (soft_index),
      .soft_data  (soft_data),
      .copy_start (copy_start),
      .copy_buffer(round_buffer),
      .copy_busy  (copy_busy),
      .classes    (classes)
  );

  // Tie off the decoder's outputs
  assign tbl_clear_busy = 1'b0;
  assign idle = 1'b1;
  assign cor_push = 1'b0;
  assign cor_beat = {BOL_AXIS_W{1'b0}};
  assign cor_kind = 2'd0;
  assign ev_deadline_stop = 1'b0;
  assign chk_done = 1'b0;
  assign chk_violation_valid = 1'b0;
  assign chk_violation_kind = 4'd0;
  assign chk_violation_detail = 4'd0;
  assign chk_violation_entry = {BOL_VREG_ENTRY_W{1'b0}};
  assign ev_bp_fault = 1'b0;
  assign walk_rd_data = {BOL_READOUT_BANKS * BOL_Q2C_W{1'b0}};
  assign frame_bits = {MAX_QUBITS{1'b0}};
  assign frame_syndrome_bits = {MAX_GENS{1'b0}};
  assign tog_out_valid = 1'b0;
  assign tog_out_qubits = {BOL_MAX_WEIGHT * BOL_QUBIT_W{1'b0}};
  assign tog_out_qubit_mask = {BOL_MAX_WEIGHT{1'b0}};
  assign ev_readout_limit = 1'b0;

endmodule
