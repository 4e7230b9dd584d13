// BP check processor

module bol_bp_proc (
    clk,
    rst_n,
    flush,
    iteration_begin,
    first_iteration,
    scale,
    live,
    soft_round,
    llr_table,
    classes,
    beat_valid,
    word,
    port_valid,
    port_row,
    port_offset,
    port_posterior,
    write_posterior,
    unsatisfied,
    sign_changed,
    class_read
);

  parameter integer MAX_GENS = 1024;
  parameter integer HAS_SOFT = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Field widths
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer POST_W = BOL_BP_POST_W;
  localparam integer MAG_W = BOL_BP_MAG_W;
  localparam integer EDGE_W = BOL_BP_EDGE_W;
  localparam integer EDGES = BOL_BP_MAX_EDGES;
  localparam integer ROW_W = BOL_BP_ROW_W;
  localparam integer OFFSET_W = BOL_BP_PORT_OFFSET_W;
  localparam integer ABS_W = POST_W;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer STATE_W = STATE_SGN_LSB + EDGES;
  localparam integer RESULT_W = STATE_SGN_LSB;

  localparam integer ORDINAL_W = $clog2(bol_bp_proc_checks(MAX_GENS));

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire iteration_begin;
  input wire first_iteration;
  input wire [BOL_BP_SCALE_W-1:0] scale;
  input wire [MAX_GENS-1:0] live;
  // The round's soft flag, table and classes go unread without soft
  /* verilator lint_off UNUSEDSIGNAL */
  input wire soft_round;
  input wire [BOL_LLR_TABLE_W-1:0] llr_table;
  input wire [MAX_GENS*BOL_CLASS_W-1:0] classes;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire beat_valid;
  input wire [BOL_BP_WORD_W-1:0] word;
  output wire [PORTS-1:0] port_valid;
  output wire [PORTS*ROW_W-1:0] port_row;
  output wire [PORTS*OFFSET_W-1:0] port_offset;
  input wire [PORTS*POST_W-1:0] port_posterior;
  output wire [PORTS*POST_W-1:0] write_posterior;
  output wire unsatisfied;
  output wire sign_changed;
  output wire class_read;

  // Stage 4 beat
  wire extr_valid;
  wire extr_last;
  wire [PORTS-1:0] extr_port_valid;
  wire [PORTS*EDGE_W-1:0] extr_edge;
  wire [PORTS*POST_W-1:0] extr_value;
  wire [PORTS*ABS_W-1:0] extr_abs;
  wire [PORTS-1:0] extr_sign;
  wire [PORTS-1:0] extr_hard;
  wire extr_syndrome;
  wire [ORDINAL_W-1:0] extr_ordinal;

  // Check state
  wire state_read;
  wire [ORDINAL_W-1:0] check_ordinal;
  wire [STATE_W-1:0] state_rdata_even;
  wire [STATE_W-1:0] state_rdata_odd;
  wire final_push;
  wire [RESULT_W-1:0] final_result;
  wire done_valid;
  wire [STATE_W-1:0] done_state;
  wire [ORDINAL_W-1:0] done_ordinal;

  bol_bp_proc_extrinsic #(
      .MAX_GENS(MAX_GENS)
  ) u_extrinsic (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .iteration_begin(iteration_begin),
      .first_iteration(first_iteration),
      .live(live),
      .beat_valid(beat_valid),
      .word(word),
      .port_valid(port_valid),
      .port_row(port_row),
      .port_offset(port_offset),
      .port_posterior(port_posterior),
      .state_read(state_read),
      .check_ordinal(check_ordinal),
      .state_rdata_even(state_rdata_even),
      .state_rdata_odd(state_rdata_odd),
      .extr_valid(extr_valid),
      .extr_last(extr_last),
      .extr_port_valid(extr_port_valid),
      .extr_edge(extr_edge),
      .extr_value(extr_value),
      .extr_abs(extr_abs),
      .extr_sign(extr_sign),
      .extr_hard(extr_hard),
      .extr_syndrome(extr_syndrome),
      .extr_ordinal(extr_ordinal)
  );

  // Check limit of a soft round
  wire start_load;
  wire [BOL_LLR_W-1:0] start_lambda;

  generate
    if (HAS_SOFT != 0) begin : g_limit
      bol_bp_proc_limit #(
          .MAX_GENS(MAX_GENS)
      ) u_limit (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .soft_round  (soft_round),
          .llr_table   (llr_table),
          .classes     (classes),
          .beat_valid  (beat_valid),
          .word        (word),
          .class_read  (class_read),
          .start_load  (start_load),
          .start_lambda(start_lambda)
      );
    end else begin : g_no_limit
      assign class_read   = 1'b0;
      assign start_load   = 1'b0;
      assign start_lambda = {BOL_LLR_W{1'b0}};
    end
  endgenerate

  bol_bp_proc_minima #(
      .MAX_GENS(MAX_GENS)
  ) u_minima (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .iteration_begin(iteration_begin),
      .scale(scale),
      .extr_valid(extr_valid),
      .extr_last(extr_last),
      .extr_port_valid(extr_port_valid),
      .extr_edge(extr_edge),
      .extr_abs(extr_abs),
      .extr_sign(extr_sign),
      .extr_hard(extr_hard),
      .extr_syndrome(extr_syndrome),
      .extr_ordinal(extr_ordinal),
      .start_load(start_load),
      .start_lambda(start_lambda),
      .final_push(final_push),
      .final_result(final_result),
      .done_valid(done_valid),
      .done_state(done_state),
      .done_ordinal(done_ordinal),
      .unsatisfied(unsatisfied)
  );

  bol_bp_proc_state #(
      .MAX_GENS(MAX_GENS)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .state_read(state_read),
      .check_ordinal(check_ordinal),
      .done_valid(done_valid),
      .done_ordinal(done_ordinal),
      .done_state(done_state),
      .state_rdata_even(state_rdata_even),
      .state_rdata_odd(state_rdata_odd)
  );

  bol_bp_proc_writeback u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .iteration_begin(iteration_begin),
      .final_push(final_push),
      .final_result(final_result),
      .extr_valid(extr_valid),
      .extr_last(extr_last),
      .extr_port_valid(extr_port_valid),
      .extr_edge(extr_edge),
      .extr_value(extr_value),
      .extr_hard(extr_hard),
      .write_posterior(write_posterior),
      .sign_changed(sign_changed)
  );

endmodule
