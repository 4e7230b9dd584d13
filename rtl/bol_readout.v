// Final readout decoder

module bol_readout (
    clk,
    rst_n,
    num_qubits,
    num_logicals,
    take,
    round_number,
    round_params,
    round_elapsed,
    round_data_x,
    round_data_z,
    x_idle,
    z_idle,
    x_walk_rd_en,
    x_walk_rd_row,
    x_walk_rd_data,
    z_walk_rd_en,
    z_walk_rd_row,
    z_walk_rd_data,
    x_frame_bits,
    x_frame_syndrome_bits,
    z_frame_bits,
    z_frame_syndrome_bits,
    x_tog_valid,
    x_tog_qubits,
    x_tog_qubit_mask,
    z_tog_valid,
    z_tog_qubits,
    z_tog_qubit_mask,
    x_room,
    z_room,
    x_ext_wr_valid,
    z_ext_wr_valid,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    tbl_clear,
    clear_busy,
    idle,
    lane_start,
    lane_round_number,
    lane_round_params,
    lane_round_elapsed,
    x_round_syndrome,
    z_round_syndrome,
    frame_clear,
    ro_valid,
    ro_data,
    ro_lane,
    ro_ready,
    ev_readout_done
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer MAX_LOGICALS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_IN_W = BOL_QUBIT_W - BOL_READOUT_BANK_W;
  localparam integer WORD_W = BOL_LOGICAL_WORD_W;
  localparam integer WORDS = MAX_LOGICALS / WORD_W;
  localparam integer PARITY_W = WORDS * WORD_W;
  localparam integer BEATS_W = BOL_LOGICALS_W - BOL_LOGICAL_WORD_SEL_W - 4;
  localparam [BEATS_W-1:0] WORDS_LIMIT = WORDS[BEATS_W-1:0];
  localparam integer QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;
  localparam [BOL_CYCLES_W-1:0] CYCLES_MAX = {BOL_CYCLES_W{1'b1}};

  // Cycles from the last walk row to the lane start, which cover the check
  // lists' trip across the lane border and each lane's walk pipeline
  localparam integer WALK_LATENCY = BOL_BORDER_IN + 1 + BOL_BORDER_OUT;
  localparam integer FLUSH_VALUE = WALK_LATENCY + 2;
  localparam integer FLUSH_W = $clog2(FLUSH_VALUE + 1);
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_VALUE[FLUSH_W-1:0];

  // Readout states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WALK = 3'd1;
  localparam [2:0] STATE_FLUSH = 3'd2;
  localparam [2:0] STATE_DECODE = 3'd3;
  localparam [2:0] STATE_BEATS = 3'd4;
  localparam [2:0] STATE_CLEAR = 3'd5;
  localparam [2:0] STATE_FOLD = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  input wire take;
  input wire [BOL_ROUND_W-1:0] round_number;
  input wire [BOL_PARAMS_W-1:0] round_params;
  input wire [BOL_CYCLES_W-1:0] round_elapsed;
  input wire [MAX_QUBITS-1:0] round_data_x;
  input wire [MAX_QUBITS-1:0] round_data_z;
  input wire x_idle;
  input wire z_idle;
  output wire x_walk_rd_en;
  output wire [ROW_IN_W-1:0] x_walk_rd_row;
  input wire [BOL_READOUT_BANKS*BOL_Q2C_W-1:0] x_walk_rd_data;
  output wire z_walk_rd_en;
  output wire [ROW_IN_W-1:0] z_walk_rd_row;
  input wire [BOL_READOUT_BANKS*BOL_Q2C_W-1:0] z_walk_rd_data;
  input wire [MAX_QUBITS-1:0] x_frame_bits;
  input wire [MAX_GENS-1:0] x_frame_syndrome_bits;
  input wire [MAX_QUBITS-1:0] z_frame_bits;
  input wire [MAX_GENS-1:0] z_frame_syndrome_bits;
  input wire x_tog_valid;
  input wire [QUBITS_W-1:0] x_tog_qubits;
  input wire [BOL_MAX_WEIGHT-1:0] x_tog_qubit_mask;
  input wire z_tog_valid;
  input wire [QUBITS_W-1:0] z_tog_qubits;
  input wire [BOL_MAX_WEIGHT-1:0] z_tog_qubit_mask;
  output wire x_room;
  output wire z_room;
  input wire x_ext_wr_valid;
  input wire z_ext_wr_valid;
  input wire [2-1:0] ext_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  input wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  input wire tbl_clear;
  output wire clear_busy;
  output wire idle;
  output wire lane_start;
  output wire [BOL_ROUND_W-1:0] lane_round_number;
  output wire [BOL_PARAMS_W-1:0] lane_round_params;
  output wire [BOL_CYCLES_W-1:0] lane_round_elapsed;
  output wire [MAX_GENS-1:0] x_round_syndrome;
  output wire [MAX_GENS-1:0] z_round_syndrome;
  output wire frame_clear;
  output wire ro_valid;
  output wire [BOL_AXIS_W-1:0] ro_data;
  output wire ro_lane;
  input wire ro_ready;
  output wire ev_readout_done;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [ROW_IN_W-1:0] row_reg;
  reg [ROW_IN_W-1:0] last_row_reg;
  reg [FLUSH_W-1:0] flush_reg;
  reg [BEATS_W-1:0] beats_reg;
  reg [BOL_LOGICAL_WORD_SEL_W-1:0] word_reg;
  reg lane_reg;
  reg [BOL_ROUND_W-1:0] number_reg;
  reg [BOL_PARAMS_W-1:0] params_reg;
  reg [BOL_CYCLES_W-1:0] elapsed_reg;

  wire x_busy;
  wire z_busy;
  wire x_clear_busy;
  wire z_clear_busy;
  wire [PARITY_W-1:0] x_parity;
  wire [PARITY_W-1:0] z_parity;

  // Walk length and parity beats of the committed code
  // The qubit count is at least one while a code is valid, and the loader
  // keeps the operator count within the build, so the clamp only guards the
  // beat index.
  // Only the row bits of the last qubit and the word bits of the operator
  // count past its last word matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_NQ_W-1:0] qubits_less_one = num_qubits - 1'b1;
  wire [BOL_LOGICALS_W-1:0] logicals_round_up = num_logicals + 9'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_IN_W-1:0] last_row_next = qubits_less_one[BOL_READOUT_BANK_W+:ROW_IN_W];
  wire [BEATS_W-1:0] beats_wanted = logicals_round_up[BOL_LOGICALS_W-1:6];
  wire [BEATS_W-1:0] beats_next = beats_wanted > WORDS_LIMIT ? WORDS_LIMIT : beats_wanted;

  // Step through the readout
  // The lanes start a fixed number of cycles after the last walk row, from
  // a counter rather than the datapath's busy flags, because the start
  // selects the lanes' round inputs at the top level. The bound checker
  // confirms that the walk pipeline is empty by then.
  wire lanes_done = x_idle && z_idle && !x_busy && !z_busy;
  wire start_now = state_reg == STATE_FLUSH && flush_reg == {FLUSH_W{1'b0}};
  wire beat_fire = state_reg == STATE_BEATS && ro_ready;
  wire last_word = {{(BEATS_W - BOL_LOGICAL_WORD_SEL_W) {1'b0}}, word_reg} == beats_reg - 1'b1;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (take) begin
          state_next = STATE_FOLD;
        end
      end
      STATE_FOLD: begin
        state_next = STATE_WALK;
      end
      STATE_WALK: begin
        if (row_reg == last_row_reg) begin
          state_next = STATE_FLUSH;
        end
      end
      STATE_FLUSH: begin
        if (start_now) begin
          state_next = STATE_DECODE;
        end
      end
      STATE_DECODE: begin
        if (lanes_done) begin
          state_next = beats_reg == {BEATS_W{1'b0}} ? STATE_CLEAR : STATE_BEATS;
        end
      end
      STATE_BEATS: begin
        if (ro_ready && lane_reg && last_word) begin
          state_next = STATE_CLEAR;
        end
      end
      STATE_CLEAR: begin
        state_next = STATE_IDLE;
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      row_reg <= {ROW_IN_W{1'b0}};
      last_row_reg <= {ROW_IN_W{1'b0}};
      flush_reg <= {FLUSH_W{1'b0}};
      beats_reg <= {BEATS_W{1'b0}};
      word_reg <= {BOL_LOGICAL_WORD_SEL_W{1'b0}};
      lane_reg <= 1'b0;
      elapsed_reg <= {BOL_CYCLES_W{1'b0}};
    end else begin
      state_reg <= state_next;

      // Count the flush cycles after the walk
      if (state_reg == STATE_WALK) begin
        flush_reg <= FLUSH_CYCLES;
      end else if (state_reg == STATE_FLUSH) begin
        flush_reg <= flush_reg - 1'b1;
      end

      // Latch the walk length and count rows
      if (state_reg == STATE_IDLE) begin
        row_reg <= {ROW_IN_W{1'b0}};
        last_row_reg <= last_row_next;
        beats_reg <= beats_next;
      end else if (state_reg == STATE_WALK) begin
        row_reg <= row_reg + 1'b1;
      end

      // Count cycles since the readout's last beat up to the lane start
      if (state_reg == STATE_IDLE) begin
        elapsed_reg <= round_elapsed == CYCLES_MAX ? CYCLES_MAX : round_elapsed + 1'b1;
      end else if (elapsed_reg != CYCLES_MAX) begin
        elapsed_reg <= elapsed_reg + 1'b1;
      end

      // Step the parity beats, the X lane's words first
      if (state_reg != STATE_BEATS) begin
        word_reg <= {BOL_LOGICAL_WORD_SEL_W{1'b0}};
        lane_reg <= 1'b0;
      end else if (beat_fire) begin
        if (last_word) begin
          word_reg <= {BOL_LOGICAL_WORD_SEL_W{1'b0}};
          lane_reg <= 1'b1;
        end else begin
          word_reg <= word_reg + 1'b1;
        end
      end
    end
  end

  // Round fields for the lanes
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && take) begin
      number_reg <= round_number;
      params_reg <= round_params;
    end
  end

  // Table writes of each lane's masks
  wire logical_write = ext_wr_sub == BOL_SUB_LOGICAL;
  wire capture = state_reg == STATE_IDLE && take;
  wire fold = state_reg == STATE_FOLD;
  wire walk_en = state_reg == STATE_WALK;
  wire tog_enable = state_reg == STATE_DECODE;

  bol_readout_lane #(
      .MAX_QUBITS  (MAX_QUBITS),
      .MAX_GENS    (MAX_GENS),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_x_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (capture),
      .data          (round_data_x),
      .fold          (fold),
      .frame         (x_frame_bits),
      .frame_syndrome(x_frame_syndrome_bits),
      .walk_en       (walk_en),
      .walk_row      (row_reg),
      .walk_rd_data  (x_walk_rd_data),
      .residual      (x_round_syndrome),
      .tog_enable    (tog_enable),
      .tog_valid     (x_tog_valid),
      .tog_qubits    (x_tog_qubits),
      .tog_qubit_mask(x_tog_qubit_mask),
      .room          (x_room),
      .parity        (x_parity),
      .busy          (x_busy),
      .wr_valid      (x_ext_wr_valid && logical_write),
      .wr_index      (ext_wr_index),
      .wr_data       (ext_wr_data),
      .tbl_clear     (tbl_clear),
      .clear_busy    (x_clear_busy)
  );

  bol_readout_lane #(
      .MAX_QUBITS  (MAX_QUBITS),
      .MAX_GENS    (MAX_GENS),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_z_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (capture),
      .data          (round_data_z),
      .fold          (fold),
      .frame         (z_frame_bits),
      .frame_syndrome(z_frame_syndrome_bits),
      .walk_en       (walk_en),
      .walk_row      (row_reg),
      .walk_rd_data  (z_walk_rd_data),
      .residual      (z_round_syndrome),
      .tog_enable    (tog_enable),
      .tog_valid     (z_tog_valid),
      .tog_qubits    (z_tog_qubits),
      .tog_qubit_mask(z_tog_qubit_mask),
      .room          (z_room),
      .parity        (z_parity),
      .busy          (z_busy),
      .wr_valid      (z_ext_wr_valid && logical_write),
      .wr_index      (ext_wr_index),
      .wr_data       (ext_wr_data),
      .tbl_clear     (tbl_clear),
      .clear_busy    (z_clear_busy)
  );

  // Parity beat of the current lane and word
  wire [PARITY_W-1:0] beat_parity = lane_reg ? z_parity : x_parity;

  // Pad the parity to four words, so that every word index selects a word
  // in a build of fewer operators
  reg [BOL_LOGICAL_WORDS*WORD_W-1:0] beat_words;

  always @(*) begin
    beat_words = {(BOL_LOGICAL_WORDS * WORD_W) {1'b0}};
    beat_words[PARITY_W-1:0] = beat_parity;
  end

  assign idle = state_reg == STATE_IDLE;
  assign clear_busy = x_clear_busy || z_clear_busy;
  assign x_walk_rd_en = walk_en;
  assign x_walk_rd_row = row_reg;
  assign z_walk_rd_en = walk_en;
  assign z_walk_rd_row = row_reg;
  assign lane_start = start_now;
  assign lane_round_number = number_reg;
  assign lane_round_params = params_reg;
  assign lane_round_elapsed = elapsed_reg;
  assign frame_clear = state_reg == STATE_CLEAR;
  assign ro_valid = state_reg == STATE_BEATS;
  assign ro_data = beat_words[word_reg*WORD_W+:WORD_W];
  assign ro_lane = lane_reg;
  assign ev_readout_done = state_reg == STATE_CLEAR;

endmodule
