// BP check processor

module bol_bp_proc (
    clk,
    rst_n,
    flush,
    iteration_begin,
    first_iteration,
    scale,
    live,
    beat_valid,
    word,
    port_valid,
    port_row,
    port_offset,
    port_posterior,
    write_posterior,
    unsatisfied,
    sign_changed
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
  localparam integer ROW_W = BOL_BP_ROW_W;
  localparam integer OFFSET_W = BOL_BP_PORT_OFFSET_W;
  localparam integer ABS_W = POST_W;
  localparam integer SUM_W = POST_W + 1;
  localparam integer PRODUCT_W = BOL_BP_SCALE_W + POST_W - 1;
  localparam integer CHECK_SPACE = 1 << BOL_CHECK_W;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer STATE_W = STATE_SGN_LSB + EDGES;
  localparam integer RESULT_W = STATE_SGN_LSB;

  // Check ordinals, split over two single-port banks by their low bit
  localparam integer ORDINAL_W = $clog2(BOL_BP_PROC_CHECKS);
  localparam integer STATE_DEPTH = BOL_BP_PROC_CHECKS / 2;
  localparam integer STATE_ADDR_W = ORDINAL_W - 1;

  // Write-back timing
  // A beat reaches the processor two cycles after its schedule read and its
  // posteriors one cycle later, and the new posterior leaves DELAY + 2 cycles
  // after the schedule read, so T waits DELAY - 3 cycles after its own stage.
  localparam integer HOLD_STAGES = BOL_BP_DELAY - 3;
  localparam integer QUEUE_DEPTH = BOL_BP_DELAY - 4;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Magnitude of an edge that does not exist
  localparam [ABS_W-1:0] ABS_EMPTY = 8'd128;
  localparam [POST_W-1:0] POST_MAX = 8'sd127;
  localparam [POST_W-1:0] POST_MIN = -8'sd127;
  localparam [MAG_W-1:0] MAG_MAX = 5'd31;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire iteration_begin;
  input wire first_iteration;
  input wire [BOL_BP_SCALE_W-1:0] scale;
  input wire [MAX_GENS-1:0] live;
  input wire beat_valid;
  input wire [BOL_BP_WORD_W-1:0] word;
  output wire [PORTS-1:0] port_valid;
  output wire [PORTS*ROW_W-1:0] port_row;
  output wire [PORTS*OFFSET_W-1:0] port_offset;
  input wire [PORTS*POST_W-1:0] port_posterior;
  output wire [PORTS*POST_W-1:0] write_posterior;
  output wire unsatisfied;
  output wire sign_changed;

  genvar port;
  genvar stage;

  // Saturate a sum to the posterior range
  function [POST_W-1:0] saturate;
    input [SUM_W-1:0] sum;
    begin
      if (!sum[SUM_W-1] && sum[SUM_W-2:0] > POST_MAX) begin
        saturate = POST_MAX;
      end else if (sum[SUM_W-1] && sum[SUM_W-2:0] < POST_MIN) begin
        saturate = POST_MIN;
      end else begin
        saturate = sum[POST_W-1:0];
      end
    end
  endfunction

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

  // Pad the live vector so that any check index selects a defined bit
  wire [CHECK_SPACE-1:0] live_padded;

  generate
    if (MAX_GENS < CHECK_SPACE) begin : g_live_pad
      assign live_padded = {{(CHECK_SPACE - MAX_GENS) {1'b0}}, live};
    end else begin : g_live_full
      assign live_padded = live[CHECK_SPACE-1:0];
    end
  endgenerate

  // Register the schedule word (stage 1)
  reg fetch_valid_reg;
  reg fetch_first_reg;
  reg fetch_last_reg;
  reg [PORTS-1:0] fetch_port_valid_reg;
  reg [PORTS*ROW_W-1:0] fetch_row_reg;
  reg [PORTS*OFFSET_W-1:0] fetch_offset_reg;
  reg [BOL_CHECK_W-1:0] fetch_check_reg;

  reg [PORTS-1:0] fetch_port_valid_next;
  reg [PORTS*ROW_W-1:0] fetch_row_next;
  reg [PORTS*OFFSET_W-1:0] fetch_offset_next;

  always @(*) begin : p_word_fields
    integer k;
    for (k = 0; k < PORTS; k = k + 1) begin
      fetch_port_valid_next[k] = beat_valid && word[k*BOL_BP_PORT_FIELD_W+BOL_BP_PORT_VALID_BIT];
      fetch_row_next[k*ROW_W+:ROW_W] = word[k*BOL_BP_PORT_FIELD_W+BOL_BP_PORT_ROW_LSB+:ROW_W];
      fetch_offset_next[k*OFFSET_W+:OFFSET_W] = word[k*BOL_BP_PORT_FIELD_W+:OFFSET_W];
    end
  end


  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_valid_reg <= 1'b0;
      fetch_first_reg <= 1'b0;
      fetch_last_reg <= 1'b0;
      fetch_port_valid_reg <= {PORTS{1'b0}};
    end else begin
      fetch_valid_reg <= beat_valid;
      fetch_first_reg <= beat_valid && word[BOL_BP_FIRST_BIT];
      fetch_last_reg <= beat_valid && word[BOL_BP_LAST_BIT];
      fetch_port_valid_reg <= fetch_port_valid_next;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      fetch_row_reg <= fetch_row_next;
      fetch_offset_reg <= fetch_offset_next;
      fetch_check_reg <= word[BOL_BP_CHECK_LSB+:BOL_CHECK_W];
    end
  end

  assign port_valid = fetch_port_valid_reg;
  assign port_row = fetch_row_reg;
  assign port_offset = fetch_offset_reg;

  // Number the edges of the check (stage 2)
  reg [EDGE_W-1:0] edge_base_reg;
  reg [ORDINAL_W-1:0] ordinal_reg;
  reg [PORTS*EDGE_W-1:0] edge_next;
  reg [EDGE_W-1:0] edge_base_next;

  always @(*) begin : p_edges
    integer k;
    reg [EDGE_W-1:0] count;
    count = fetch_first_reg ? {EDGE_W{1'b0}} : edge_base_reg;
    for (k = 0; k < PORTS; k = k + 1) begin
      edge_next[k*EDGE_W+:EDGE_W] = count;
      count = count + {{(EDGE_W - 1) {1'b0}}, fetch_port_valid_reg[k]};
    end
    edge_base_next = count;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      edge_base_reg <= {EDGE_W{1'b0}};
      ordinal_reg   <= {ORDINAL_W{1'b0}};
    end else begin
      if (fetch_valid_reg) begin
        edge_base_reg <= edge_base_next;
      end
      if (iteration_begin) begin
        ordinal_reg <= {ORDINAL_W{1'b0}};
      end else if (fetch_valid_reg && fetch_first_reg) begin
        ordinal_reg <= ordinal_reg + 1'b1;
      end
    end
  end

  // Carry the beat and its check to stage 3
  reg decode_valid_reg;
  reg decode_first_reg;
  reg decode_last_reg;
  reg [PORTS-1:0] decode_port_valid_reg;
  reg [PORTS*EDGE_W-1:0] decode_edge_reg;
  reg decode_syndrome_reg;
  reg [ORDINAL_W-1:0] decode_ordinal_reg;
  reg decode_bank_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      decode_valid_reg <= 1'b0;
      decode_first_reg <= 1'b0;
      decode_last_reg <= 1'b0;
      decode_port_valid_reg <= {PORTS{1'b0}};
    end else begin
      decode_valid_reg <= fetch_valid_reg;
      decode_first_reg <= fetch_first_reg;
      decode_last_reg <= fetch_last_reg;
      decode_port_valid_reg <= fetch_port_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      decode_edge_reg <= edge_next;
    end
    if (fetch_valid_reg && fetch_first_reg) begin
      decode_syndrome_reg <= live_padded[fetch_check_reg];
      decode_ordinal_reg <= ordinal_reg;
      decode_bank_reg <= ordinal_reg[0];
    end
  end

  // Read the stored check state at the first beat
  wire state_read = fetch_valid_reg && fetch_first_reg;
  wire [STATE_ADDR_W-1:0] state_read_addr = ordinal_reg[ORDINAL_W-1:1];
  wire [STATE_W-1:0] state_rdata_even;
  wire [STATE_W-1:0] state_rdata_odd;

  // Old messages (stage 3)
  reg [STATE_W-1:0] state_reg;
  wire [STATE_W-1:0] state_stored = decode_bank_reg ? state_rdata_odd : state_rdata_even;
  wire [STATE_W-1:0] state_current = !decode_first_reg ? state_reg :
      first_iteration ? {STATE_W{1'b0}} : state_stored;
  wire [MAG_W-1:0] state_m1 = state_current[STATE_M1_LSB+:MAG_W];
  wire [MAG_W-1:0] state_m2 = state_current[STATE_M2_LSB+:MAG_W];
  wire [EDGE_W-1:0] state_idx = state_current[STATE_IDX_LSB+:EDGE_W];
  wire state_par = state_current[STATE_PAR_BIT];
  wire [EDGES-1:0] state_sgn = state_current[STATE_SGN_LSB+:EDGES];
  reg [PORTS*MAG_W-1:0] old_mag_next;
  reg [PORTS-1:0] old_neg_next;

  always @(*) begin : p_old_messages
    integer k;
    reg [EDGE_W-1:0] edge_index;
    for (k = 0; k < PORTS; k = k + 1) begin
      edge_index = decode_edge_reg[k*EDGE_W+:EDGE_W];
      old_mag_next[k*MAG_W+:MAG_W] = (edge_index == state_idx) ? state_m2 : state_m1;
      old_neg_next[k] = state_par ^ state_sgn[edge_index];
    end
  end

  always @(posedge clk) begin
    if (decode_valid_reg) begin
      state_reg <= state_current;
    end
  end

  reg read_valid_reg;
  reg read_last_reg;
  reg [PORTS-1:0] read_port_valid_reg;
  reg [PORTS*EDGE_W-1:0] read_edge_reg;
  reg [PORTS*POST_W-1:0] read_posterior_reg;
  reg [PORTS*MAG_W-1:0] read_old_mag_reg;
  reg [PORTS-1:0] read_old_neg_reg;
  reg read_syndrome_reg;
  reg [ORDINAL_W-1:0] read_ordinal_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
      read_last_reg <= 1'b0;
      read_port_valid_reg <= {PORTS{1'b0}};
    end else begin
      read_valid_reg <= decode_valid_reg;
      read_last_reg <= decode_last_reg;
      read_port_valid_reg <= decode_port_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (decode_valid_reg) begin
      read_edge_reg <= decode_edge_reg;
      read_posterior_reg <= port_posterior;
      read_old_mag_reg <= old_mag_next;
      read_old_neg_reg <= old_neg_next;
      read_syndrome_reg <= decode_syndrome_reg;
      read_ordinal_reg <= decode_ordinal_reg;
    end
  end

  // Extrinsic values T = sat(L - R_old) (stage 4)
  reg [PORTS*POST_W-1:0] extr_next;
  reg [PORTS*ABS_W-1:0] extr_abs_next;
  reg [PORTS-1:0] hard_next;

  always @(*) begin : p_extrinsic
    integer k;
    reg [SUM_W-1:0] posterior_wide;
    reg [SUM_W-1:0] message_wide;
    reg [POST_W-1:0] value;
    reg [POST_W-1:0] negated;
    for (k = 0; k < PORTS; k = k + 1) begin
      posterior_wide = {
        read_posterior_reg[k*POST_W+POST_W-1], read_posterior_reg[k*POST_W+:POST_W]
      };
      message_wide = {{(SUM_W - MAG_W) {1'b0}}, read_old_mag_reg[k*MAG_W+:MAG_W]};
      value = saturate(
          read_old_neg_reg[k] ? posterior_wide + message_wide : posterior_wide - message_wide);
      negated = -value;
      extr_next[k*POST_W+:POST_W] = value;
      extr_abs_next[k*ABS_W+:ABS_W] = !read_port_valid_reg[k] ? ABS_EMPTY :
          value[POST_W-1] ? negated : value;
      hard_next[k] = read_posterior_reg[k*POST_W+POST_W-1];
    end
  end

  reg extr_valid_reg;
  reg extr_last_reg;
  reg [PORTS-1:0] extr_port_valid_reg;
  reg [PORTS*EDGE_W-1:0] extr_edge_reg;
  reg [PORTS*POST_W-1:0] extr_value_reg;
  reg [PORTS*ABS_W-1:0] extr_abs_reg;
  reg [PORTS-1:0] extr_hard_reg;
  reg extr_syndrome_reg;
  reg [ORDINAL_W-1:0] extr_ordinal_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      extr_valid_reg <= 1'b0;
      extr_last_reg <= 1'b0;
      extr_port_valid_reg <= {PORTS{1'b0}};
    end else begin
      extr_valid_reg <= read_valid_reg;
      extr_last_reg <= read_last_reg;
      extr_port_valid_reg <= read_port_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      extr_edge_reg <= read_edge_reg;
      extr_value_reg <= extr_next;
      extr_abs_reg <= extr_abs_next;
      extr_hard_reg <= hard_next;
      extr_syndrome_reg <= read_syndrome_reg;
      extr_ordinal_reg <= read_ordinal_reg;
    end
  end

  // Sort the beat's four magnitudes (stage 5)
  wire [PORTS-1:0] extr_sign;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_sign
      assign extr_sign[port] = extr_value_reg[port*POST_W+POST_W-1];
    end
  endgenerate

  wire [ABS_W-1:0] abs0 = extr_abs_reg[0*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs1 = extr_abs_reg[1*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs2 = extr_abs_reg[2*ABS_W+:ABS_W];
  wire [ABS_W-1:0] abs3 = extr_abs_reg[3*ABS_W+:ABS_W];
  wire [EDGE_W-1:0] edge0 = extr_edge_reg[0*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge1 = extr_edge_reg[1*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge2 = extr_edge_reg[2*EDGE_W+:EDGE_W];
  wire [EDGE_W-1:0] edge3 = extr_edge_reg[3*EDGE_W+:EDGE_W];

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
  wire beat_sign_parity = ^(extr_sign & extr_port_valid_reg);
  wire beat_hard_parity = ^(extr_hard_reg & extr_port_valid_reg);
  reg [EDGES-1:0] beat_signs;

  always @(*) begin : p_beat_signs
    integer k;
    beat_signs = {EDGES{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      if (extr_port_valid_reg[k] && extr_sign[k]) begin
        beat_signs[extr_edge_reg[k*EDGE_W+:EDGE_W]] = 1'b1;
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
      sort_valid_reg <= extr_valid_reg;
      sort_last_reg  <= extr_last_reg;
    end
  end

  always @(posedge clk) begin
    if (extr_valid_reg) begin
      sort_min1_reg <= beat_min1;
      sort_min2_reg <= beat_min2;
      sort_idx_reg <= beat_idx;
      sort_sign_parity_reg <= beat_sign_parity;
      sort_hard_parity_reg <= beat_hard_parity;
      sort_signs_reg <= beat_signs;
      sort_syndrome_reg <= extr_syndrome_reg;
      sort_ordinal_reg <= extr_ordinal_reg;
    end
  end

  // Merge the beat into the check (stage 6)
  // The accumulator is emptied after each last beat, so a check always
  // starts from the empty marker and the earlier beats win ties.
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
  wire final_push = sort_valid_reg && sort_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || final_push) begin
      acc_min1_reg <= ABS_EMPTY;
      acc_min2_reg <= ABS_EMPTY;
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

  // Store the check state
  // Reads take the bank port, so a write that meets a read on its bank waits
  // one cycle. Consecutive ordinals alternate banks and at most one check
  // starts and one ends per beat, so the held write always drains before the
  // bank is wanted again.
  reg [1:0] deferred_valid_reg;
  reg [STATE_ADDR_W-1:0] deferred_addr_reg[0:1];
  reg [STATE_W-1:0] deferred_data_reg[0:1];
  wire [1:0] bank_read;
  wire [1:0] bank_new_write;
  wire [1:0] bank_en;
  wire [1:0] bank_we;
  wire [STATE_ADDR_W-1:0] bank_addr[0:1];
  wire [STATE_W-1:0] bank_wdata[0:1];
  wire [STATE_W-1:0] bank_rdata[0:1];
  wire [STATE_ADDR_W-1:0] done_addr = done_ordinal_reg[ORDINAL_W-1:1];

  generate
    for (stage = 0; stage < 2; stage = stage + 1) begin : g_state_bank
      assign bank_read[stage] = state_read && (ordinal_reg[0] == stage);
      assign bank_new_write[stage] = done_valid_reg && (done_ordinal_reg[0] == stage);
      assign bank_en[stage] = bank_read[stage] || deferred_valid_reg[stage] || bank_new_write[stage];
      assign bank_we[stage] = !bank_read[stage];
      assign bank_addr[stage] = bank_read[stage] ? state_read_addr :
          deferred_valid_reg[stage] ? deferred_addr_reg[stage] : done_addr;
      assign bank_wdata[stage] = deferred_valid_reg[stage] ? deferred_data_reg[stage] : done_state_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          deferred_valid_reg[stage] <= 1'b0;
        end else begin
          deferred_valid_reg[stage] <= bank_read[stage] && bank_new_write[stage];
        end
      end

      always @(posedge clk) begin
        if (bank_read[stage] && bank_new_write[stage]) begin
          deferred_addr_reg[stage] <= done_addr;
          deferred_data_reg[stage] <= done_state_reg;
        end
      end

      bol_ram_sp #(
          .WIDTH(STATE_W),
          .DEPTH(STATE_DEPTH)
      ) u_state (
          .clk  (clk),
          .en   (bank_en[stage]),
          .we   (bank_we[stage]),
          .addr (bank_addr[stage]),
          .wdata(bank_wdata[stage]),
          .rdata(bank_rdata[stage])
      );
    end
  endgenerate

  assign state_rdata_even = bank_rdata[0];
  assign state_rdata_odd  = bank_rdata[1];

  // Queue finished checks until their write-back
  reg [RESULT_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  wire queue_pop;
  wire [QUEUE_COUNT_W-1:0] queue_slot = queue_count_reg - {{(QUEUE_COUNT_W - 1) {1'b0}}, queue_pop};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      queue_count_reg <= queue_slot + {{(QUEUE_COUNT_W - 1) {1'b0}}, final_push};
    end
  end

  // The entry past the end shifts in as don't-care
  wire [RESULT_W-1:0] queue_next[0:QUEUE_DEPTH-1];

  generate
    for (stage = 0; stage < QUEUE_DEPTH; stage = stage + 1) begin : g_queue
      if (stage < QUEUE_DEPTH - 1) begin : g_shift
        assign queue_next[stage] = queue_reg[stage+1];
      end else begin : g_tail
        assign queue_next[stage] = queue_reg[stage];
      end

      always @(posedge clk) begin
        if (final_push && queue_slot == stage) begin
          queue_reg[stage] <= final_state[RESULT_W-1:0];
        end else if (queue_pop) begin
          queue_reg[stage] <= queue_next[stage];
        end
      end
    end
  endgenerate

  // Hold T and the edge until the write-back
  reg [HOLD_STAGES-1:0] hold_beat_reg;
  reg [HOLD_STAGES-1:0] hold_last_reg;
  reg [PORTS-1:0] hold_port_valid_reg[0:HOLD_STAGES-1];
  reg [PORTS*POST_W-1:0] hold_value_reg[0:HOLD_STAGES-1];
  reg [PORTS*EDGE_W-1:0] hold_edge_reg[0:HOLD_STAGES-1];
  reg [PORTS-1:0] hold_hard_reg[0:HOLD_STAGES-1];

  always @(posedge clk) begin : p_hold_control
    integer index;
    if (!rst_n || flush) begin
      hold_beat_reg <= {HOLD_STAGES{1'b0}};
      hold_last_reg <= {HOLD_STAGES{1'b0}};
      for (index = 0; index < HOLD_STAGES; index = index + 1) begin
        hold_port_valid_reg[index] <= {PORTS{1'b0}};
      end
    end else begin
      hold_beat_reg[0] <= extr_valid_reg;
      hold_last_reg[0] <= extr_last_reg;
      hold_port_valid_reg[0] <= extr_port_valid_reg;
      for (index = 1; index < HOLD_STAGES; index = index + 1) begin
        hold_beat_reg[index] <= hold_beat_reg[index-1];
        hold_last_reg[index] <= hold_last_reg[index-1];
        hold_port_valid_reg[index] <= hold_port_valid_reg[index-1];
      end
    end
  end

  always @(posedge clk) begin : p_hold_data
    integer index;
    hold_value_reg[0] <= extr_value_reg;
    hold_edge_reg[0]  <= extr_edge_reg;
    hold_hard_reg[0]  <= extr_hard_reg;
    for (index = 1; index < HOLD_STAGES; index = index + 1) begin
      hold_value_reg[index] <= hold_value_reg[index-1];
      hold_edge_reg[index]  <= hold_edge_reg[index-1];
      hold_hard_reg[index]  <= hold_hard_reg[index-1];
    end
  end

  // New posteriors L = sat(T + R) (stage DELAY + 2)
  wire write_beat = hold_beat_reg[HOLD_STAGES-1];
  wire [PORTS-1:0] write_port_valid = hold_port_valid_reg[HOLD_STAGES-1];
  wire [PORTS*POST_W-1:0] write_value = hold_value_reg[HOLD_STAGES-1];
  wire [PORTS*EDGE_W-1:0] write_edge = hold_edge_reg[HOLD_STAGES-1];
  wire [PORTS-1:0] write_hard = hold_hard_reg[HOLD_STAGES-1];
  wire [RESULT_W-1:0] head = queue_reg[0];
  wire [MAG_W-1:0] head_m1 = head[STATE_M1_LSB+:MAG_W];
  wire [MAG_W-1:0] head_m2 = head[STATE_M2_LSB+:MAG_W];
  wire [EDGE_W-1:0] head_idx = head[STATE_IDX_LSB+:EDGE_W];
  wire head_par = head[STATE_PAR_BIT];
  reg [PORTS*POST_W-1:0] new_posterior;
  reg [PORTS-1:0] new_sign_changed;

  assign queue_pop = write_beat && hold_last_reg[HOLD_STAGES-1];

  always @(*) begin : p_new_posteriors
    integer k;
    reg [POST_W-1:0] value;
    reg [SUM_W-1:0] value_wide;
    reg [SUM_W-1:0] message_wide;
    reg [POST_W-1:0] result;
    for (k = 0; k < PORTS; k = k + 1) begin
      value = write_value[k*POST_W+:POST_W];
      value_wide = {value[POST_W-1], value};
      message_wide = {
        {(SUM_W - MAG_W) {1'b0}}, (write_edge[k*EDGE_W+:EDGE_W] == head_idx) ? head_m2 : head_m1
      };
      result = saturate((head_par ^ value[POST_W-1]) ? value_wide - message_wide :
                        value_wide + message_wide);
      new_posterior[k*POST_W+:POST_W] = result;
      new_sign_changed[k] = write_port_valid[k] && (result[POST_W-1] != write_hard[k]);
    end
  end

  reg [PORTS*POST_W-1:0] write_posterior_reg;
  reg sign_changed_reg;

  always @(posedge clk) begin
    write_posterior_reg <= new_posterior;
  end

  always @(posedge clk) begin
    if (!rst_n || flush || iteration_begin) begin
      sign_changed_reg <= 1'b0;
    end else if (write_beat && new_sign_changed != {PORTS{1'b0}}) begin
      sign_changed_reg <= 1'b1;
    end
  end

  assign write_posterior = write_posterior_reg;
  assign unsatisfied = unsatisfied_reg;
  assign sign_changed = sign_changed_reg;

endmodule
