// Extended table word checks

module bol_ext_word_check (
    sub,
    index,
    word,
    num_qubits,
    lane_checks,
    num_logicals,
    qubit_high,
    check_high,
    row_high,
    entry_high,
    logical_high,
    keep
);

  parameter integer MAX_QUBITS = 2048;

  // Most constants of the shared header belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [2-1:0] sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] index;
  input wire [BOL_BP_WORD_W-1:0] word;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NQ_W-1:0] lane_checks;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire qubit_high;
  output wire check_high;
  output wire row_high;
  output wire entry_high;
  output wire logical_high;
  output wire [BOL_BP_WORD_W-1:0] keep;

  // Posterior rows
  // A lean build may hold fewer qubits than one bank row, and it refuses the
  // extended table anyway, so its row limit only has to be nonzero.
  localparam integer BP_ROWS = (MAX_QUBITS >= BOL_BP_BANKS) ? MAX_QUBITS / BOL_BP_BANKS : 1;
  localparam integer ROW_LIMIT_W = BOL_BP_ROW_W + 1;
  localparam [ROW_LIMIT_W-1:0] ROW_LIMIT = BP_ROWS[ROW_LIMIT_W-1:0];

  // Stored bits per sub-table
  localparam [BOL_BP_WORD_W-1:0] PLACE_KEEP = 64'h0000_0000_0000_87FF;
  localparam [BOL_BP_WORD_W-1:0] SCHED_KEEP = 64'h33FF_9FF9_FF9F_F9FF;
  localparam [BOL_BP_WORD_W-1:0] LOGICAL_KEEP = {BOL_BP_WORD_W{1'b1}};

  // Logical operator count split at the word boundary
  localparam integer OPERATOR_BIT_W = 6;
  localparam integer OPERATOR_WORD_W = BOL_LOGICALS_W - OPERATOR_BIT_W;

  wire is_place = sub == BOL_SUB_PLACEMENT;
  wire is_sched = sub == BOL_SUB_SCHEDULE;
  wire is_logical = sub == BOL_SUB_LOGICAL;

  // Split placement and schedule words
  wire place_valid = word[BOL_BP_PLACE_VALID_BIT];
  wire [BOL_QUBIT_W-1:0] place_qubit = word[0+:BOL_QUBIT_W];
  wire sched_first = word[BOL_BP_FIRST_BIT];
  wire [BOL_CHECK_W-1:0] sched_check = word[BOL_BP_CHECK_LSB+:BOL_CHECK_W];

  // Compare port rows against the posterior rows
  reg [BOL_BP_PORTS-1:0] sched_row_high;
  integer port;
  always @* begin
    for (port = 0; port < BOL_BP_PORTS; port = port + 1) begin
      sched_row_high[port] = word[BOL_BP_PORT_FIELD_W*port+BOL_BP_PORT_VALID_BIT] &&
          ({1'b0, word[BOL_BP_PORT_FIELD_W*port+BOL_BP_PORT_ROW_LSB+:BOL_BP_ROW_W]} >= ROW_LIMIT);
    end
  end

  // Split a logical mask entry into qubit and word
  wire [BOL_QUBIT_W-1:0] mask_qubit = index[BOL_LOGICAL_WORD_SEL_W+:BOL_QUBIT_W];
  wire [OPERATOR_WORD_W-1:0] mask_word = {
    {(OPERATOR_WORD_W - BOL_LOGICAL_WORD_SEL_W) {1'b0}}, index[0+:BOL_LOGICAL_WORD_SEL_W]
  };
  wire [OPERATOR_WORD_W-1:0] count_word = num_logicals[OPERATOR_BIT_W+:OPERATOR_WORD_W];
  wire [OPERATOR_BIT_W-1:0] count_bit = num_logicals[0+:OPERATOR_BIT_W];

  // Mark operators of the word below the count
  reg [BOL_LOGICAL_WORD_W-1:0] operator_live;
  integer operator_index;
  always @* begin
    for (
        operator_index = 0; operator_index < BOL_LOGICAL_WORD_W; operator_index = operator_index + 1
    ) begin
      operator_live[operator_index] = (mask_word < count_word) ||
          ((mask_word == count_word) && (operator_index < count_bit));
    end
  end

  assign qubit_high = is_place && place_valid && ({1'b0, place_qubit} >= num_qubits);
  assign check_high = is_sched && sched_first && ({2'b00, sched_check} >= lane_checks);
  assign row_high = is_sched && (|sched_row_high);
  assign entry_high = is_logical && ({1'b0, mask_qubit} >= num_qubits);
  assign logical_high = is_logical && (|(word & ~operator_live));
  assign keep = is_place ? PLACE_KEEP : is_sched ? SCHED_KEEP : LOGICAL_KEEP;

endmodule
