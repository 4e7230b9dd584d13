// BP check minima

module bol_bp_proc_minima (
    clk,
    rst_n,
    flush,
    iteration_begin,
    scale,
    extr_valid,
    extr_last,
    extr_port_valid,
    extr_edge,
    extr_abs,
    extr_sign,
    extr_hard,
    extr_syndrome,
    extr_ordinal,
    start_load,
    start_lambda,
    final_push,
    final_result,
    done_valid,
    done_state,
    done_ordinal,
    unsatisfied
);

  parameter integer MAX_GENS = 1024;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Field widths
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer POST_W = BOL_BP_POST_W;
  localparam integer MAG_W = BOL_BP_MAG_W;
  localparam integer EDGE_W = BOL_BP_EDGE_W;
  localparam integer EDGES = BOL_BP_MAX_EDGES;
  localparam integer ABS_W = POST_W;
  localparam integer PRODUCT_W = BOL_BP_SCALE_W + POST_W - 1;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer STATE_W = STATE_SGN_LSB + EDGES;
  localparam integer RESULT_W = STATE_SGN_LSB;

  localparam integer ORDINAL_W = $clog2(bol_bp_proc_checks(MAX_GENS));

  // Magnitude of an edge that does not exist
  localparam [ABS_W-1:0] ABS_EMPTY = 8'd128;
  localparam [POST_W-1:0] POST_MAX = 8'sd127;
  localparam [MAG_W-1:0] MAG_MAX = 5'd31;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire iteration_begin;
  input wire [BOL_BP_SCALE_W-1:0] scale;
  input wire extr_valid;
  input wire extr_last;
  input wire [PORTS-1:0] extr_port_valid;
  input wire [PORTS*EDGE_W-1:0] extr_edge;
  input wire [PORTS*ABS_W-1:0] extr_abs;
  input wire [PORTS-1:0] extr_sign;
  input wire [PORTS-1:0] extr_hard;
  input wire extr_syndrome;
  input wire [ORDINAL_W-1:0] extr_ordinal;
  input wire start_load;
  input wire [BOL_LLR_W-1:0] start_lambda;
  output wire final_push;
  output wire [RESULT_W-1:0] final_result;
  output wire done_valid;
  output wire [STATE_W-1:0] done_state;
  output wire [ORDINAL_W-1:0] done_ordinal;
  output wire unsatisfied;

  // Scale a minimum, clamping the empty marker to 127 first
  function [MAG_W-1:0] scale_min;
    input [ABS_W-1:0] value;
    input [BOL_BP_SCALE_W-1:0] factor;
    reg [POST_W-2:0] clamped;
    // The four fraction bits of the product are dropped by the floor
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PRODUCT_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      clamped = value[ABS_W-1] ? POST_MAX[POST_W-2:0] : value[POST_W-2:0];
      product = clamped * factor;
      if (product[PRODUCT_W-1:MAG_W+4] != 0) begin
        scale_min = MAG_MAX;
      end else begin
        scale_min = product[MAG_W+3:4];
      end
    end
  endfunction

  // Sort the beat's four magnitudes (stage 5)
  wire [ABS_W-1:0] abs0 = extr_abs[0*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs1 = extr_abs[1*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs2 = extr_abs[2*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs3 = extr_abs[3*ABS_W+:ABS_W];
  wire [EDGE_W-1:0] edge0 = extr_edge[0*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge1 = extr_edge[1*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge2 = extr_edge[2*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge3 = extr_edge[3*EDGE_W+:EDGE_W];

  // Order each pair, the lower port winning ties
  wire low_first = abs0 <= abs1;
  wire [ABS_W-1:0] low_min = low_first ? abs0 : abs1;
  wire [ABS_W-1:0] low_max = low_first ? abs1 : abs0;
  wire [EDGE_W-1:0] low_idx = low_first ? edge0 : edge1;
  wire high_first = abs2 <= abs3;
  wire [ABS_W-1:0] high_min = high_first ? abs2 : abs3;
  wire [ABS_W-1:0] high_max = high_first ? abs3 : abs2;
  wire [EDGE_W-1:0] high_idx = high_first ? edge2 : edge3;

  // Merge the pairs
  wire take_low = low_min <= high_min;
  wire low_max_first = low_max <= high_min;
  wire low_min_first = low_min <= high_max;
  wire [ABS_W-1:0] beat_min1 = take_low ? low_min : high_min;
  wire [EDGE_W-1:0] beat_idx = take_low ? low_idx : high_idx;
  wire [ABS_W-1:0] beat_min2 = take_low ? (low_max_first ? low_max : high_min) :
      (low_min_first ? low_min : high_max);

  // Collect parities and signs of the beat
  wire beat_sign_parity = ^(extr_sign & extr_port_valid);
  wire beat_hard_parity = ^(extr_hard & extr_port_valid);
  reg [EDGES-1:0] beat_signs;

  always @(*) begin : p_beat_signs
    integer k;
    beat_signs = {EDGES{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      if (extr_port_valid[k] && extr_sign[k]) begin
        beat_signs[extr_edge[k*EDGE_W+:EDGE_W]] = 1'b1;
      end
    end
  end

  reg sort_valid_reg;
  reg sort_last_reg;
  reg [ABS_W-1:0] sort_min1_reg;
  reg [ABS_W-1:0] sort_min2_reg;
  reg [EDGE_W-1:0] sort_idx_reg;
  reg sort_sign_parity_reg;
  reg sort_hard_parity_reg;
  reg [EDGES-1:0] sort_signs_reg;
  reg sort_syndrome_reg;
  reg [ORDINAL_W-1:0] sort_ordinal_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sort_valid_reg <= 1'b0;
      sort_last_reg  <= 1'b0;
    end else begin
      sort_valid_reg <= extr_valid;
      sort_last_reg  <= extr_last;
    end
  end

  always @(posedge clk) begin
    if (extr_valid) begin
      sort_min1_reg <= beat_min1;
      sort_min2_reg <= beat_min2;
      sort_idx_reg <= beat_idx;
      sort_sign_parity_reg <= beat_sign_parity;
      sort_hard_parity_reg <= beat_hard_parity;
      sort_signs_reg <= beat_signs;
      sort_syndrome_reg <= extr_syndrome;
      sort_ordinal_reg <= extr_ordinal;
    end
  end

  // Merge the beat into the check (stage 6)
  // The accumulator is emptied after each last beat, so a check always
  // starts from the empty marker and the earlier beats win ties. In a soft
  // round both minima start at the check's lambda instead, loaded as its
  // first beat enters the sort stage, which limits them without a compare.
  reg [ABS_W-1:0] acc_min1_reg;
  reg [ABS_W-1:0] acc_min2_reg;
  reg [EDGE_W-1:0] acc_idx_reg;
  reg acc_sign_parity_reg;
  reg acc_hard_parity_reg;
  reg [EDGES-1:0] acc_signs_reg;

  wire take_acc = acc_min1_reg <= sort_min1_reg;
  wire acc_min2_first = acc_min2_reg <= sort_min1_reg;
  wire acc_min1_first = acc_min1_reg <= sort_min2_reg;
  wire [ABS_W-1:0] merged_min1 = take_acc ? acc_min1_reg : sort_min1_reg;
  wire [EDGE_W-1:0] merged_idx = take_acc ? acc_idx_reg : sort_idx_reg;
  wire [ABS_W-1:0] merged_min2 = take_acc ? (acc_min2_first ? acc_min2_reg : sort_min1_reg) :
      (acc_min1_first ? acc_min1_reg : sort_min2_reg);
  wire merged_sign_parity = acc_sign_parity_reg ^ sort_sign_parity_reg;
  wire merged_hard_parity = acc_hard_parity_reg ^ sort_hard_parity_reg;
  wire [EDGES-1:0] merged_signs = acc_signs_reg | sort_signs_reg;

  // Scale every candidate beside the compares, which is exact because the
  // scaling is monotonic
  wire [MAG_W-1:0] scaled_acc_min1 = scale_min(acc_min1_reg, scale);
  wire [MAG_W-1:0] scaled_acc_min2 = scale_min(acc_min2_reg, scale);
  wire [MAG_W-1:0] scaled_sort_min1 = scale_min(sort_min1_reg, scale);
  wire [MAG_W-1:0] scaled_sort_min2 = scale_min(sort_min2_reg, scale);
  wire [MAG_W-1:0] final_m1 = take_acc ? scaled_acc_min1 : scaled_sort_min1;
  wire [MAG_W-1:0] final_m2 = take_acc ? (acc_min2_first ? scaled_acc_min2 : scaled_sort_min1) :
      (acc_min1_first ? scaled_acc_min1 : scaled_sort_min2);
  wire final_par = sort_syndrome_reg ^ merged_sign_parity;
  wire final_satisfied = sort_syndrome_reg == merged_hard_parity;
  wire [STATE_W-1:0] final_state = {merged_signs, final_par, merged_idx, final_m2, final_m1};
  assign final_result = final_state[RESULT_W-1:0];
  assign final_push   = sort_valid_reg && sort_last_reg;

  wire restart = flush || start_load || final_push;
  wire [ABS_W-1:0] acc_start = start_load && !flush ?
      {{(ABS_W - BOL_LLR_W) {1'b0}}, start_lambda} : ABS_EMPTY;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_min1_reg <= ABS_EMPTY;
      acc_min2_reg <= ABS_EMPTY;
      acc_idx_reg <= {EDGE_W{1'b0}};
      acc_sign_parity_reg <= 1'b0;
      acc_hard_parity_reg <= 1'b0;
      acc_signs_reg <= {EDGES{1'b0}};
    end else if (restart) begin
      acc_min1_reg <= acc_start;
      acc_min2_reg <= acc_start;
      acc_idx_reg <= {EDGE_W{1'b0}};
      acc_sign_parity_reg <= 1'b0;
      acc_hard_parity_reg <= 1'b0;
      acc_signs_reg <= {EDGES{1'b0}};
    end else if (sort_valid_reg) begin
      acc_min1_reg <= merged_min1;
      acc_min2_reg <= merged_min2;
      acc_idx_reg <= merged_idx;
      acc_sign_parity_reg <= merged_sign_parity;
      acc_hard_parity_reg <= merged_hard_parity;
      acc_signs_reg <= merged_signs;
    end
  end

  // Hold the finished check for the state store (stage 7)
  reg done_valid_reg;
  reg done_satisfied_reg;
  reg [STATE_W-1:0] done_state_reg;
  reg [ORDINAL_W-1:0] done_ordinal_reg;
  reg unsatisfied_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= final_push;
    end
  end

  always @(posedge clk) begin
    if (final_push) begin
      done_satisfied_reg <= final_satisfied;
      done_state_reg <= final_state;
      done_ordinal_reg <= sort_ordinal_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || iteration_begin) begin
      unsatisfied_reg <= 1'b0;
    end else if (done_valid_reg && !done_satisfied_reg) begin
      unsatisfied_reg <= 1'b1;
    end
  end

  assign done_valid   = done_valid_reg;
  assign done_state   = done_state_reg;
  assign done_ordinal = done_ordinal_reg;
  assign unsatisfied  = unsatisfied_reg;

endmodule
