// BP check limit

module bol_bp_proc_limit (
    clk,
    rst_n,
    flush,
    soft_round,
    llr_table,
    classes,
    beat_valid,
    word,
    class_read,
    start_load,
    start_lambda
);

  parameter integer MAX_GENS = 1024;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLASS_W = BOL_CLASS_W;
  localparam integer LLR_W = BOL_LLR_W;
  localparam integer CHECK_SPACE = 1 << BOL_CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire soft_round;
  input wire [BOL_LLR_TABLE_W-1:0] llr_table;
  input wire [MAX_GENS*CLASS_W-1:0] classes;
  input wire beat_valid;
  // Only the check number and the first flag of the word are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_BP_WORD_W-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire class_read;
  output wire start_load;
  output wire [LLR_W-1:0] start_lambda;

  // Pad the classes so that any check index selects a defined class
  wire [CHECK_SPACE*CLASS_W-1:0] classes_padded;

  generate
    if (MAX_GENS < CHECK_SPACE) begin : g_class_pad
      assign classes_padded = {{((CHECK_SPACE - MAX_GENS) * CLASS_W) {1'b0}}, classes};
    end else begin : g_class_full
      assign classes_padded = classes[CHECK_SPACE*CLASS_W-1:0];
    end
  endgenerate

  // Take the check of a first beat (stage 1)
  reg first_fetch_reg;
  reg [BOL_CHECK_W-1:0] check_reg;

  // Select its class (stage 2)
  // The 1,024:1 select has this stage to itself, beside the live bit's.
  reg first_class_reg;
  reg [CLASS_W-1:0] class_reg;

  // Map the class through the table (stage 3)
  reg first_lambda_reg;
  reg [LLR_W-1:0] lambda_reg;

  // Hold lambda beside the first beat's extrinsic values (stage 4)
  reg first_start_reg;
  reg [LLR_W-1:0] start_lambda_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      first_fetch_reg  <= 1'b0;
      first_class_reg  <= 1'b0;
      first_lambda_reg <= 1'b0;
      first_start_reg  <= 1'b0;
    end else begin
      first_fetch_reg  <= soft_round && beat_valid && word[BOL_BP_FIRST_BIT];
      first_class_reg  <= first_fetch_reg;
      first_lambda_reg <= first_class_reg;
      first_start_reg  <= first_lambda_reg;
    end
  end

  always @(posedge clk) begin
    if (beat_valid && word[BOL_BP_FIRST_BIT]) begin
      check_reg <= word[BOL_BP_CHECK_LSB+:BOL_CHECK_W];
    end
    if (first_fetch_reg) begin
      class_reg <= classes_padded[check_reg*CLASS_W+:CLASS_W];
    end
    if (first_class_reg) begin
      lambda_reg <= llr_table[class_reg*LLR_W+:LLR_W];
    end
    if (first_lambda_reg) begin
      start_lambda_reg <= lambda_reg;
    end
  end

  assign class_read   = first_fetch_reg;
  assign start_load   = first_start_reg;
  assign start_lambda = start_lambda_reg;

endmodule
