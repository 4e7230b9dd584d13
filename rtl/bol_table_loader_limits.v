// Table loader limit checks

module bol_table_loader_limits (
    clk,
    rst_n,
    clear_start,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    entry_valid,
    entry_order,
    entry_lane,
    entry_table,
    entry_sub,
    entry_index,
    entry_data,
    checked_valid,
    checked_write,
    checked_violation,
    checked_kind,
    checked_lane,
    checked_table,
    checked_sub,
    checked_index,
    checked_data
);

  parameter integer MAX_QUBITS = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;

  input wire clk;
  input wire rst_n;
  input wire clear_start;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_gens;
  input wire [BOL_NG_W-1:0] z_gens;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  input wire entry_valid;
  input wire entry_order;
  input wire entry_lane;
  input wire [2-1:0] entry_table;
  input wire [2-1:0] entry_sub;
  input wire [INDEX_W-1:0] entry_index;
  input wire [BOL_ENTRY_W-1:0] entry_data;
  output wire checked_valid;
  output wire checked_write;
  output wire checked_violation;
  output wire [4-1:0] checked_kind;
  output wire checked_lane;
  output wire [2-1:0] checked_table;
  output wire [2-1:0] checked_sub;
  output wire [INDEX_W-1:0] checked_index;
  output wire [BOL_ENTRY_W-1:0] checked_data;

  // Entry field limits
  localparam [BOL_WEIGHT_W-1:0] WEIGHT_LIMIT = BOL_MAX_WEIGHT[BOL_WEIGHT_W-1:0];
  localparam [BOL_ADJ_COUNT_W-1:0] ADJ_LIMIT = BOL_MAX_ADJ[BOL_ADJ_COUNT_W-1:0];
  localparam [BOL_CHECK_GENS_W-1:0] CHECK_GENS_LIMIT = BOL_MAX_CHECK_GENS[BOL_CHECK_GENS_W-1:0];
  localparam [BOL_QUBIT_CHECKS_W-1:0] QUBIT_CHECKS_LIMIT = BOL_MAX_QUBIT_CHECKS[BOL_QUBIT_CHECKS_W-1:0];
  localparam integer DEGREE_W = BOL_ADJ_COUNT_W;
  localparam [DEGREE_W-1:0] DEGREE_LIMIT = BOL_MAX_QUBIT_CHECKS[DEGREE_W-1:0];

  // Checked entry
  reg p2_valid_reg;
  reg p2_order_reg;
  reg p2_lane_reg;
  reg [1:0] p2_table_reg;
  reg [1:0] p2_sub_reg;
  reg [INDEX_W-1:0] p2_index_reg;
  reg [BOL_ENTRY_W-1:0] p2_data_reg;
  reg [BOL_VIOL_ENTRY_RANGE:BOL_VIOL_WEIGHT] p2_flags_reg;
  reg p2_adj_order_reg;
  reg p2_row_reg;
  reg p2_logical_reg;
  reg [BOL_MAX_WEIGHT*DEGREE_W-1:0] p2_degree_reg;

  // Pick lane geometry
  wire [BOL_NQ_W-1:0] lane_gens = {1'b0, entry_lane ? z_gens : x_gens};
  wire [BOL_NQ_W-1:0] lane_checks = {1'b0, entry_lane ? x_gens : z_gens};

  // Check extended table words
  wire ext_qubit_high;
  wire ext_check_high;
  wire ext_row_high;
  wire ext_entry_high;
  wire ext_logical_high;
  wire [BOL_BP_WORD_W-1:0] ext_keep;

  bol_ext_word_check #(
      .MAX_QUBITS(MAX_QUBITS)
  ) u_ext_word_check (
      .sub(entry_sub),
      .index(entry_index),
      .word(entry_data[0+:BOL_BP_WORD_W]),
      .num_qubits(num_qubits),
      .lane_checks(lane_checks),
      .num_logicals(num_logicals),
      .qubit_high(ext_qubit_high),
      .check_high(ext_check_high),
      .row_high(ext_row_high),
      .entry_high(ext_entry_high),
      .logical_high(ext_logical_high),
      .keep(ext_keep)
  );

  // Split entry fields
  wire [BOL_WEIGHT_W-1:0] gen_weight = entry_data[0+:BOL_WEIGHT_W];
  wire [BOL_ADJ_COUNT_W-1:0] gen_count = entry_data[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W];
  wire [BOL_CHECK_GENS_W-1:0] c2g_count = entry_data[0+:BOL_CHECK_GENS_W];
  wire [BOL_QUBIT_CHECKS_W-1:0] q2c_count = entry_data[0+:BOL_QUBIT_CHECKS_W];

  reg [BOL_MAX_WEIGHT-1:0] weight_live;
  reg [BOL_MAX_ADJ-1:0] adj_live;
  reg [BOL_MAX_CHECK_GENS-1:0] c2g_live;
  reg [BOL_MAX_QUBIT_CHECKS-1:0] q2c_live;
  reg [BOL_MAX_WEIGHT-1:0] qubit_high;
  reg [BOL_MAX_ADJ-1:0] adj_check_high;
  reg [BOL_MAX_ADJ-1:0] adj_check_order;
  reg [BOL_MAX_ADJ-1:0] adj_mask_bad;
  reg [BOL_MAX_CHECK_GENS-1:0] c2g_gen_high;
  reg [BOL_MAX_QUBIT_CHECKS-1:0] q2c_check_high;
  reg [BOL_MAX_WEIGHT*DEGREE_W-1:0] degree;
  reg [BOL_ENTRY_W-1:0] keep;
  reg [BOL_MASK_W-1:0] mask;

  // Compare slots against limits
  integer cmp_slot;
  always @* begin
    for (cmp_slot = 0; cmp_slot < BOL_MAX_WEIGHT; cmp_slot = cmp_slot + 1) begin
      weight_live[cmp_slot] = cmp_slot < gen_weight;
      qubit_high[cmp_slot] = {1'b0, entry_data[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*cmp_slot+:BOL_QUBIT_W]} >=
          num_qubits;
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_ADJ; cmp_slot = cmp_slot + 1) begin
      adj_live[cmp_slot] = cmp_slot < gen_count;
      adj_check_high[cmp_slot] = {2'b00, entry_data[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+:BOL_CHECK_W]}
          >= lane_checks;
      mask = entry_data[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+BOL_CHECK_W+:BOL_MASK_W];
      adj_mask_bad[cmp_slot] = (mask == {BOL_MASK_W{1'b0}}) || ((mask & ~weight_live) != 0);
    end

    adj_check_order[0] = 1'b0;
    for (cmp_slot = 1; cmp_slot < BOL_MAX_ADJ; cmp_slot = cmp_slot + 1) begin
      adj_check_order[cmp_slot] = entry_data[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+:BOL_CHECK_W] <=
          entry_data[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*(cmp_slot-1)+:BOL_CHECK_W];
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_CHECK_GENS; cmp_slot = cmp_slot + 1) begin
      c2g_live[cmp_slot] = cmp_slot < c2g_count;
      c2g_gen_high[cmp_slot] = {2'b00, entry_data[BOL_C2G_GEN_LSB+BOL_GEN_W*cmp_slot+:BOL_GEN_W]} >=
          lane_gens;
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_QUBIT_CHECKS; cmp_slot = cmp_slot + 1) begin
      q2c_live[cmp_slot] = cmp_slot < q2c_count;
      q2c_check_high[cmp_slot] = {2'b00, entry_data[BOL_Q2C_CHECK_LSB+BOL_CHECK_W*cmp_slot+:BOL_CHECK_W]}
          >= lane_checks;
    end
  end

  // Sum sixteen bits in a balanced adder tree
  function [DEGREE_W-1:0] count_ones;
    input [BOL_MAX_ADJ-1:0] column;
    reg [15:0] pair_sum;
    reg [11:0] quad_sum;
    reg [7:0] octet_sum;
    integer node;
    begin
      for (node = 0; node < 8; node = node + 1) begin
        pair_sum[2*node+:2] = {1'b0, column[2*node]} + {1'b0, column[2*node+1]};
      end
      for (node = 0; node < 4; node = node + 1) begin
        quad_sum[3*node+:3] = {1'b0, pair_sum[4*node+:2]} + {1'b0, pair_sum[4*node+2+:2]};
      end
      for (node = 0; node < 2; node = node + 1) begin
        octet_sum[4*node+:4] = {1'b0, quad_sum[6*node+:3]} + {1'b0, quad_sum[6*node+3+:3]};
      end
      count_ones = {1'b0, octet_sum[3:0]} + {1'b0, octet_sum[7:4]};
    end
  endfunction

  // Count masks per qubit slot
  reg [BOL_MAX_ADJ-1:0] degree_column;
  integer degree_slot;
  integer degree_adj;
  always @* begin
    degree = {BOL_MAX_WEIGHT * DEGREE_W{1'b0}};
    degree_column = {BOL_MAX_ADJ{1'b0}};
    for (degree_slot = 0; degree_slot < BOL_MAX_WEIGHT; degree_slot = degree_slot + 1) begin
      for (degree_adj = 0; degree_adj < BOL_MAX_ADJ; degree_adj = degree_adj + 1) begin
        degree_column[degree_adj] = adj_live[degree_adj] &&
            entry_data[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*degree_adj+BOL_CHECK_W+degree_slot];
      end
      degree[DEGREE_W*degree_slot+:DEGREE_W] = count_ones(degree_column);
    end
  end

  // Keep slots below weight and count
  integer keep_slot;
  always @* begin
    keep = {BOL_ENTRY_W{1'b0}};
    case (entry_table)
      BOL_TABLE_GEN: begin
        keep[0+:BOL_ADJ_SLOT_LSB] = {BOL_ADJ_SLOT_LSB{1'b1}};
        for (keep_slot = 0; keep_slot < BOL_MAX_ADJ; keep_slot = keep_slot + 1) begin
          keep[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*keep_slot+:BOL_ADJ_SLOT_W] = {BOL_ADJ_SLOT_W{adj_live[keep_slot]}};
        end
        for (keep_slot = 0; keep_slot < BOL_MAX_WEIGHT; keep_slot = keep_slot + 1) begin
          keep[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*keep_slot+:BOL_QUBIT_W] = {BOL_QUBIT_W{weight_live[keep_slot]}};
        end
      end
      BOL_TABLE_CHECK: begin
        keep[0+:BOL_C2G_GEN_LSB] = {BOL_C2G_GEN_LSB{1'b1}};
        for (keep_slot = 0; keep_slot < BOL_MAX_CHECK_GENS; keep_slot = keep_slot + 1) begin
          keep[BOL_C2G_GEN_LSB+BOL_GEN_W*keep_slot+:BOL_GEN_W] = {BOL_GEN_W{c2g_live[keep_slot]}};
        end
      end
      BOL_TABLE_QUBIT: begin
        keep[0+:BOL_Q2C_CHECK_LSB] = {BOL_Q2C_CHECK_LSB{1'b1}};
        for (keep_slot = 0; keep_slot < BOL_MAX_QUBIT_CHECKS; keep_slot = keep_slot + 1) begin
          keep[BOL_Q2C_CHECK_LSB+BOL_CHECK_W*keep_slot+:BOL_CHECK_W] = {BOL_CHECK_W{q2c_live[keep_slot]}};
        end
      end
      default: begin
        keep[0+:BOL_BP_WORD_W] = ext_keep;
      end
    endcase
  end

  // Gather rule flags per table
  wire is_gen = entry_table == BOL_TABLE_GEN;
  wire is_check = entry_table == BOL_TABLE_CHECK;
  wire is_qubit = entry_table == BOL_TABLE_QUBIT;
  wire is_ext = entry_table == BOL_TABLE_EXTENDED;
  wire [BOL_NQ_W-1:0] entry_limit = is_gen ? lane_gens : is_check ? lane_checks : num_qubits;
  reg [BOL_VIOL_ENTRY_RANGE:BOL_VIOL_WEIGHT] flags;

  always @* begin
    flags = {BOL_VIOL_ENTRY_RANGE{1'b0}};
    flags[BOL_VIOL_WEIGHT] = is_gen && ((gen_weight == {BOL_WEIGHT_W{1'b0}}) ||
                                        (gen_weight > WEIGHT_LIMIT));
    flags[BOL_VIOL_ADJ_COUNT] = is_gen && (gen_count > ADJ_LIMIT);
    flags[BOL_VIOL_QUBIT_INDEX] = (is_gen && |(qubit_high & weight_live)) ||
        (is_ext && ext_qubit_high);
    flags[BOL_VIOL_CHECK_INDEX] = (is_gen && |(adj_check_high & adj_live)) ||
        (is_qubit && |(q2c_check_high & q2c_live)) || (is_ext && ext_check_high);
    flags[BOL_VIOL_MASK] = is_gen && |(adj_mask_bad & adj_live);
    flags[BOL_VIOL_GENS_COUNT] = is_check && (c2g_count > CHECK_GENS_LIMIT);
    flags[BOL_VIOL_GEN_INDEX] = is_check && |(c2g_gen_high & c2g_live);
    flags[BOL_VIOL_CHECKS_COUNT] = is_qubit && (q2c_count > QUBIT_CHECKS_LIMIT);
    flags[BOL_VIOL_ENTRY_RANGE] = (!is_ext && (entry_index >= {1'b0, entry_limit})) ||
        (is_ext && ext_entry_high);
  end

  // Register checked entry
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      p2_valid_reg <= 1'b0;
      p2_order_reg <= 1'b0;
      p2_lane_reg <= 1'b0;
      p2_table_reg <= BOL_TABLE_GEN;
      p2_sub_reg <= BOL_SUB_PLACEMENT;
      p2_index_reg <= {INDEX_W{1'b0}};
      p2_flags_reg <= {BOL_VIOL_ENTRY_RANGE{1'b0}};
      p2_adj_order_reg <= 1'b0;
      p2_row_reg <= 1'b0;
      p2_logical_reg <= 1'b0;
      p2_degree_reg <= {BOL_MAX_WEIGHT * DEGREE_W{1'b0}};
    end else begin
      p2_valid_reg <= entry_valid;
      p2_order_reg <= entry_order;
      p2_lane_reg <= entry_lane;
      p2_table_reg <= entry_table;
      p2_sub_reg <= entry_sub;
      p2_index_reg <= entry_index;
      p2_flags_reg <= flags;
      p2_adj_order_reg <= is_gen && |(adj_check_order & adj_live);
      p2_row_reg <= is_ext && ext_row_high;
      p2_logical_reg <= is_ext && ext_logical_high;
      p2_degree_reg <= is_gen ? degree : {BOL_MAX_WEIGHT * DEGREE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (entry_valid) begin
      p2_data_reg <= entry_data & keep;
    end
  end

  // Pick lowest violated kind
  reg degree_bad;
  reg [3:0] kind;
  integer kind_slot;
  always @* begin
    degree_bad = 1'b0;
    for (kind_slot = 0; kind_slot < BOL_MAX_WEIGHT; kind_slot = kind_slot + 1) begin
      degree_bad = degree_bad || (p2_degree_reg[DEGREE_W*kind_slot+:DEGREE_W] > DEGREE_LIMIT);
    end

    if (p2_order_reg) begin
      kind = BOL_VIOL_WORD_ORDER;
    end else if (p2_flags_reg[BOL_VIOL_WEIGHT]) begin
      kind = BOL_VIOL_WEIGHT;
    end else if (p2_flags_reg[BOL_VIOL_ADJ_COUNT]) begin
      kind = BOL_VIOL_ADJ_COUNT;
    end else if (p2_flags_reg[BOL_VIOL_QUBIT_INDEX]) begin
      kind = BOL_VIOL_QUBIT_INDEX;
    end else if (p2_flags_reg[BOL_VIOL_CHECK_INDEX]) begin
      kind = BOL_VIOL_CHECK_INDEX;
    end else if (p2_flags_reg[BOL_VIOL_MASK]) begin
      kind = BOL_VIOL_MASK;
    end else if (degree_bad) begin
      kind = BOL_VIOL_QUBIT_DEGREE;
    end else if (p2_flags_reg[BOL_VIOL_GENS_COUNT]) begin
      kind = BOL_VIOL_GENS_COUNT;
    end else if (p2_flags_reg[BOL_VIOL_GEN_INDEX]) begin
      kind = BOL_VIOL_GEN_INDEX;
    end else if (p2_flags_reg[BOL_VIOL_CHECKS_COUNT]) begin
      kind = BOL_VIOL_CHECKS_COUNT;
    end else if (p2_flags_reg[BOL_VIOL_ENTRY_RANGE]) begin
      kind = BOL_VIOL_ENTRY_RANGE;
    end else if (p2_adj_order_reg) begin
      kind = BOL_VIOL_ADJ_ORDER;
    end else if (p2_row_reg) begin
      kind = BOL_VIOL_SCHEDULE;
    end else if (p2_logical_reg) begin
      kind = BOL_VIOL_LOGICAL;
    end else begin
      kind = BOL_VIOL_NONE;
    end
  end

  wire p2_write = p2_valid_reg && (kind == BOL_VIOL_NONE);
  wire p2_violation = p2_valid_reg && (kind != BOL_VIOL_NONE);

  assign checked_valid = p2_valid_reg;
  assign checked_write = p2_write;
  assign checked_violation = p2_violation;
  assign checked_kind = kind;
  assign checked_lane = p2_lane_reg;
  assign checked_table = p2_table_reg;
  assign checked_sub = p2_sub_reg;
  assign checked_index = p2_index_reg;
  assign checked_data = p2_data_reg;

endmodule
