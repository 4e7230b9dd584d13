// Flip commit

module bol_commit (
    clk,
    rst_n,
    start,
    start_gen,
    start_mask,
    g2q_rd_en,
    g2q_rd_index,
    g2q_rd_data,
    adj_rd_en,
    adj_rd_index,
    adj_rd_data,
    tog_valid,
    tog_qubits,
    tog_qubit_mask,
    tog_checks,
    tog_check_mask,
    cor_push,
    cor_beat,
    changed_valid,
    changed_checks,
    changed_mask,
    busy,
    done
);

  /* verilator lint_off UNUSEDPARAM */
  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;

  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [BOL_GEN_W-1:0] start_gen;
  input wire [BOL_MASK_W-1:0] start_mask;
  output wire g2q_rd_en;
  output wire [BOL_GEN_W-1:0] g2q_rd_index;
  output wire adj_rd_en;
  output wire [BOL_GEN_W-1:0] adj_rd_index;
  output wire tog_valid;
  output wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits;
  output wire [BOL_MAX_WEIGHT-1:0] tog_qubit_mask;
  output wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks;
  output wire [BOL_MAX_ADJ-1:0] tog_check_mask;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire changed_valid;
  output wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  output wire [BOL_MAX_ADJ-1:0] changed_mask;
  output wire busy;
  output wire done;

  // The weight and count fields are not read because the loader zeroes
  // every slot past them, so such slots never toggle anything
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_G2Q_W-1:0] g2q_rd_data;
  input wire [BOL_ADJ_W-1:0] adj_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // States
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_APPLY = 3'd2;
  localparam [2:0] STATE_BEAT = 3'd3;
  localparam [2:0] STATE_FINISH = 3'd4;

  // Correction beat layout
  localparam integer SLOTS_PER_BEAT = BOL_AXIS_W / BOL_SLOT_W;
  localparam integer SLOT_PAD_W = BOL_SLOT_VALID_BIT - BOL_QUBIT_W;
  localparam integer SLOT_LIST_W = BOL_MAX_WEIGHT * BOL_SLOT_W;
  localparam [BOL_SIZE_W-1:0] ONE_BEAT_LIMIT = SLOTS_PER_BEAT[BOL_SIZE_W-1:0];

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [BOL_GEN_W-1:0] gen_reg;
  reg [BOL_MASK_W-1:0] subset_reg;
  reg tog_valid_reg;
  reg [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits_reg;
  reg [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks_reg;
  reg [BOL_MAX_ADJ-1:0] tog_check_mask_reg;
  reg cor_push_reg;
  reg [BOL_AXIS_W-1:0] cor_beat_reg;
  reg [BOL_AXIS_W-1:0] second_beat_reg;
  reg done_reg;

  // Unpack the table entries
  wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] entry_qubits =
      g2q_rd_data[BOL_G2Q_QUBIT_LSB+:BOL_MAX_WEIGHT*BOL_QUBIT_W];
  reg [BOL_MAX_ADJ*BOL_CHECK_W-1:0] entry_checks;
  reg [BOL_MAX_ADJ-1:0] entry_toggles;

  // Toggle checks covered an odd number of times
  always @(*) begin : p_adjacency
    integer k;
    reg [BOL_ADJ_SLOT_W-1:0] slot;
    for (k = 0; k < BOL_MAX_ADJ; k = k + 1) begin
      slot = adj_rd_data[BOL_ADJ_SLOT_LSB+k*BOL_ADJ_SLOT_W+:BOL_ADJ_SLOT_W];
      entry_checks[k*BOL_CHECK_W+:BOL_CHECK_W] = slot[BOL_CHECK_W-1:0];
      entry_toggles[k] = ^(slot[BOL_CHECK_W+:BOL_MASK_W] & subset_reg);
    end
  end

  // Pack the subset qubits in slot order
  reg [SLOT_LIST_W-1:0] slot_list;
  reg [ BOL_SIZE_W-1:0] qubit_count;

  always @(*) begin : p_pack
    integer i;
    slot_list   = {SLOT_LIST_W{1'b0}};
    qubit_count = {BOL_SIZE_W{1'b0}};
    for (i = 0; i < BOL_MAX_WEIGHT; i = i + 1) begin
      if (subset_reg[i]) begin
        slot_list[qubit_count*BOL_SLOT_W+:BOL_SLOT_W] = {
          1'b1, {SLOT_PAD_W{1'b0}}, entry_qubits[i*BOL_QUBIT_W+:BOL_QUBIT_W]
        };
        qubit_count = qubit_count + 1'b1;
      end
    end
  end

  wire two_beats = qubit_count > ONE_BEAT_LIMIT;

  // Control
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = STATE_READ;
        end
      end
      STATE_READ: begin
        state_next = STATE_APPLY;
      end
      STATE_APPLY: begin
        state_next = two_beats ? STATE_BEAT : STATE_FINISH;
      end
      STATE_BEAT: begin
        state_next = STATE_FINISH;
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      tog_valid_reg <= 1'b0;
      cor_push_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      tog_valid_reg <= state_reg == STATE_APPLY;
      cor_push_reg <= (state_reg == STATE_APPLY && qubit_count != 0) || state_reg == STATE_BEAT;
      done_reg <= state_reg == STATE_FINISH;
    end
  end

  // Capture the selection
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      gen_reg <= start_gen;
      subset_reg <= start_mask;
    end
  end

  // Register toggles and beats
  always @(posedge clk) begin
    if (state_reg == STATE_APPLY) begin
      tog_qubits_reg <= entry_qubits;
      tog_checks_reg <= entry_checks;
      tog_check_mask_reg <= entry_toggles;
      cor_beat_reg <= slot_list[0+:BOL_AXIS_W];
      second_beat_reg <= slot_list[BOL_AXIS_W+:BOL_AXIS_W];
    end else if (state_reg == STATE_BEAT) begin
      cor_beat_reg <= second_beat_reg;
    end
  end

  assign g2q_rd_en = state_reg == STATE_READ;
  assign g2q_rd_index = gen_reg;
  assign adj_rd_en = state_reg == STATE_READ;
  assign adj_rd_index = gen_reg;
  assign tog_valid = tog_valid_reg;
  assign tog_qubits = tog_qubits_reg;
  assign tog_qubit_mask = subset_reg;
  assign tog_checks = tog_checks_reg;
  assign tog_check_mask = tog_check_mask_reg;
  assign cor_push = cor_push_reg;
  assign cor_beat = cor_beat_reg;
  assign changed_valid = tog_valid_reg;
  assign changed_checks = tog_checks_reg;
  assign changed_mask = tog_check_mask_reg;
  assign busy = state_reg != STATE_IDLE;
  assign done = done_reg;

endmodule
