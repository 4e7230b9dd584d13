// BP check limit at two sizes

module bp_limit_sizes (
    clk,
    rst_n,
    flush,
    soft_round,
    llr_table,
    classes,
    beat_valid,
    word,
    test_class_read,
    test_start_load,
    test_start_lambda,
    full_class_read,
    full_start_load,
    full_start_lambda
);

  parameter integer MAX_GENS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The full size fills the check space, so its classes need no padding
  localparam integer FULL_GENS = 1 << BOL_CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire soft_round;
  input wire [BOL_LLR_TABLE_W-1:0] llr_table;
  input wire [FULL_GENS*BOL_CLASS_W-1:0] classes;
  input wire beat_valid;
  input wire [BOL_BP_WORD_W-1:0] word;
  output wire test_class_read;
  output wire test_start_load;
  output wire [BOL_LLR_W-1:0] test_start_lambda;
  output wire full_class_read;
  output wire full_start_load;
  output wire [BOL_LLR_W-1:0] full_start_lambda;

  // Test size
  bol_bp_proc_limit #(
      .MAX_GENS(MAX_GENS)
  ) u_test (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .soft_round  (soft_round),
      .llr_table   (llr_table),
      .classes     (classes[MAX_GENS*BOL_CLASS_W-1:0]),
      .beat_valid  (beat_valid),
      .word        (word),
      .class_read  (test_class_read),
      .start_load  (test_start_load),
      .start_lambda(test_start_lambda)
  );

  // Full size
  bol_bp_proc_limit #(
      .MAX_GENS(FULL_GENS)
  ) u_full (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .soft_round  (soft_round),
      .llr_table   (llr_table),
      .classes     (classes),
      .beat_valid  (beat_valid),
      .word        (word),
      .class_read  (full_class_read),
      .start_load  (full_start_load),
      .start_lambda(full_start_lambda)
  );

endmodule
