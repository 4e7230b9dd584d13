// BP extrinsic values

module bol_bp_proc_extrinsic (
    clk,
    rst_n,
    flush,
    iteration_begin,
    first_iteration,
    live,
    beat_valid,
    word,
    port_valid,
    port_row,
    port_offset,
    port_posterior,
    state_read,
    check_ordinal,
    state_rdata_even,
    state_rdata_odd,
    extr_valid,
    extr_last,
    extr_port_valid,
    extr_edge,
    extr_value,
    extr_abs,
    extr_sign,
    extr_hard,
    extr_syndrome,
    extr_ordinal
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
  localparam integer CHECK_SPACE = 1 << BOL_CHECK_W;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer STATE_W = STATE_SGN_LSB + EDGES;

  localparam integer ORDINAL_W = $clog2(bol_bp_proc_checks(MAX_GENS));

  // Magnitude of an edge that does not exist
  localparam [ABS_W-1:0] ABS_EMPTY = 8'd128;
  localparam [POST_W-1:0] POST_MAX = 8'sd127;
  localparam [POST_W-1:0] POST_MIN = -8'sd127;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire iteration_begin;
  input wire first_iteration;
  input wire [MAX_GENS-1:0] live;
  input wire beat_valid;
  input wire [BOL_BP_WORD_W-1:0] word;
  output wire [PORTS-1:0] port_valid;
  output wire [PORTS*ROW_W-1:0] port_row;
  output wire [PORTS*OFFSET_W-1:0] port_offset;
  input wire [PORTS*POST_W-1:0] port_posterior;
  output wire state_read;
  output wire [ORDINAL_W-1:0] check_ordinal;
  input wire [STATE_W-1:0] state_rdata_even;
  input wire [STATE_W-1:0] state_rdata_odd;
  output wire extr_valid;
  output wire extr_last;
  output wire [PORTS-1:0] extr_port_valid;
  output wire [PORTS*EDGE_W-1:0] extr_edge;
  output wire [PORTS*POST_W-1:0] extr_value;
  output wire [PORTS*ABS_W-1:0] extr_abs;
  output wire [PORTS-1:0] extr_sign;
  output wire [PORTS-1:0] extr_hard;
  output wire extr_syndrome;
  output wire [ORDINAL_W-1:0] extr_ordinal;

  genvar port;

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
  assign state_read = fetch_valid_reg && fetch_first_reg;
  assign check_ordinal = ordinal_reg;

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

  assign extr_valid = extr_valid_reg;
  assign extr_last = extr_last_reg;
  assign extr_port_valid = extr_port_valid_reg;
  assign extr_edge = extr_edge_reg;
  assign extr_value = extr_value_reg;
  assign extr_abs = extr_abs_reg;
  assign extr_hard = extr_hard_reg;
  assign extr_syndrome = extr_syndrome_reg;
  assign extr_ordinal = extr_ordinal_reg;

  // Take the sign of each extrinsic value
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_sign
      assign extr_sign[port] = extr_value_reg[port*POST_W+POST_W-1];
    end
  endgenerate

endmodule
