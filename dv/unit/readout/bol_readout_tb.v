// Readout unit test harness

module bol_readout_tb (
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
    tbl_wr_valid,
    tbl_wr_index,
    tbl_wr_data,
    tbl_clear,
    clear_busy,
    x_q2c_rd_en,
    z_q2c_rd_en,
    q2c_rd_index,
    x_q2c_rd_data,
    z_q2c_rd_data,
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

  parameter integer MAX_QUBITS = 128;
  parameter integer MAX_GENS = 64;
  parameter integer MAX_LOGICALS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_IN_W = BOL_QUBIT_W - BOL_READOUT_BANK_W;
  localparam integer WALK_DATA_W = BOL_READOUT_BANKS * BOL_Q2C_W;
  localparam integer QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;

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
  input wire [2-1:0] tbl_wr_valid;
  input wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  input wire [BOL_Q2C_W-1:0] tbl_wr_data;
  input wire tbl_clear;
  output wire clear_busy;
  input wire x_q2c_rd_en;
  input wire z_q2c_rd_en;
  input wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  output wire [BOL_Q2C_W-1:0] x_q2c_rd_data;
  output wire [BOL_Q2C_W-1:0] z_q2c_rd_data;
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

  wire x_walk_rd_en;
  wire [ROW_IN_W-1:0] x_walk_rd_row;
  wire [WALK_DATA_W-1:0] x_walk_rd_data;
  wire z_walk_rd_en;
  wire [ROW_IN_W-1:0] z_walk_rd_row;
  wire [WALK_DATA_W-1:0] z_walk_rd_data;
  wire x_tables_rd_en;
  wire [ROW_IN_W-1:0] x_tables_rd_row;
  wire [WALK_DATA_W-1:0] x_tables_rd_data;
  wire z_tables_rd_en;
  wire [ROW_IN_W-1:0] z_tables_rd_row;
  wire [WALK_DATA_W-1:0] z_tables_rd_data;
  wire ro_clear_busy;
  wire x_tables_clear_busy;
  wire z_tables_clear_busy;
  wire [BOL_ENTRY_W-1:0] entry = {{(BOL_ENTRY_W - BOL_Q2C_W) {1'b0}}, tbl_wr_data};

  // Unused read ports of the code tables
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_G2Q_W-1:0] x_g2q_rd_data;
  wire [BOL_ADJ_W-1:0] x_adj_rd_data;
  wire [BOL_C2G_W-1:0] x_c2g_rd_data;
  wire [BOL_G2Q_W-1:0] z_g2q_rd_data;
  wire [BOL_ADJ_W-1:0] z_adj_rd_data;
  wire [BOL_C2G_W-1:0] z_c2g_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk reads cross the lane border
  // Each way passes one register per border stage, as at the top, so the
  // check lists answer BOL_BORDER_IN + 1 + BOL_BORDER_OUT cycles after the
  // request. The request flags reset to no request, as the border's do.
  localparam integer REQUEST_W = 2 * ROW_IN_W;
  localparam integer ANSWER_W = 2 * WALK_DATA_W;

  reg [BOL_BORDER_IN*2-1:0] request_valid_reg;
  reg [BOL_BORDER_IN*REQUEST_W-1:0] request_row_reg;
  reg [BOL_BORDER_OUT*ANSWER_W-1:0] answer_data_reg;

  always @(posedge clk) begin : walk_request
    integer stage;
    if (!rst_n) begin
      request_valid_reg <= {(BOL_BORDER_IN * 2) {1'b0}};
    end else begin
      request_valid_reg[1:0] <= {z_walk_rd_en, x_walk_rd_en};
      for (stage = 1; stage < BOL_BORDER_IN; stage = stage + 1) begin
        request_valid_reg[stage*2+:2] <= request_valid_reg[(stage-1)*2+:2];
      end
    end
    request_row_reg[REQUEST_W-1:0] <= {z_walk_rd_row, x_walk_rd_row};
    for (stage = 1; stage < BOL_BORDER_IN; stage = stage + 1) begin
      request_row_reg[stage*REQUEST_W+:REQUEST_W] <= request_row_reg[(stage-1)*REQUEST_W+:REQUEST_W];
    end
  end

  always @(posedge clk) begin : walk_answer
    integer stage;
    answer_data_reg[ANSWER_W-1:0] <= {z_tables_rd_data, x_tables_rd_data};
    for (stage = 1; stage < BOL_BORDER_OUT; stage = stage + 1) begin
      answer_data_reg[stage*ANSWER_W+:ANSWER_W] <= answer_data_reg[(stage-1)*ANSWER_W+:ANSWER_W];
    end
  end

  assign x_tables_rd_en  = request_valid_reg[(BOL_BORDER_IN-1)*2];
  assign z_tables_rd_en  = request_valid_reg[(BOL_BORDER_IN-1)*2+1];
  assign x_tables_rd_row = request_row_reg[(BOL_BORDER_IN-1)*REQUEST_W+:ROW_IN_W];
  assign z_tables_rd_row = request_row_reg[(BOL_BORDER_IN-1)*REQUEST_W+ROW_IN_W+:ROW_IN_W];
  assign x_walk_rd_data  = answer_data_reg[(BOL_BORDER_OUT-1)*ANSWER_W+:WALK_DATA_W];
  assign z_walk_rd_data  = answer_data_reg[(BOL_BORDER_OUT-1)*ANSWER_W+WALK_DATA_W+:WALK_DATA_W];

  bol_code_tables #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(1)
  ) u_x_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_wr_valid[0]),
      .wr_table    (BOL_TABLE_QUBIT),
      .wr_index    (tbl_wr_index),
      .wr_data     (entry),
      .clear       (tbl_clear),
      .clear_busy  (x_tables_clear_busy),
      .g2q_rd_en   (1'b0),
      .g2q_rd_index({BOL_GEN_W{1'b0}}),
      .g2q_rd_data (x_g2q_rd_data),
      .adj_rd_en   (1'b0),
      .adj_rd_index({BOL_GEN_W{1'b0}}),
      .adj_rd_data (x_adj_rd_data),
      .c2g_rd_en   (1'b0),
      .c2g_rd_index({BOL_CHECK_W{1'b0}}),
      .c2g_rd_data (x_c2g_rd_data),
      .q2c_rd_en   (x_q2c_rd_en),
      .q2c_rd_index(q2c_rd_index),
      .q2c_rd_data (x_q2c_rd_data),
      .walk_rd_en  (x_tables_rd_en),
      .walk_rd_row (x_tables_rd_row),
      .walk_rd_data(x_tables_rd_data)
  );

  bol_code_tables #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(1)
  ) u_z_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_wr_valid[1]),
      .wr_table    (BOL_TABLE_QUBIT),
      .wr_index    (tbl_wr_index),
      .wr_data     (entry),
      .clear       (tbl_clear),
      .clear_busy  (z_tables_clear_busy),
      .g2q_rd_en   (1'b0),
      .g2q_rd_index({BOL_GEN_W{1'b0}}),
      .g2q_rd_data (z_g2q_rd_data),
      .adj_rd_en   (1'b0),
      .adj_rd_index({BOL_GEN_W{1'b0}}),
      .adj_rd_data (z_adj_rd_data),
      .c2g_rd_en   (1'b0),
      .c2g_rd_index({BOL_CHECK_W{1'b0}}),
      .c2g_rd_data (z_c2g_rd_data),
      .q2c_rd_en   (z_q2c_rd_en),
      .q2c_rd_index(q2c_rd_index),
      .q2c_rd_data (z_q2c_rd_data),
      .walk_rd_en  (z_tables_rd_en),
      .walk_rd_row (z_tables_rd_row),
      .walk_rd_data(z_tables_rd_data)
  );

  bol_readout #(
      .MAX_QUBITS  (MAX_QUBITS),
      .MAX_GENS    (MAX_GENS),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_readout (
      .clk                  (clk),
      .rst_n                (rst_n),
      .num_qubits           (num_qubits),
      .num_logicals         (num_logicals),
      .take                 (take),
      .round_number         (round_number),
      .round_params         (round_params),
      .round_elapsed        (round_elapsed),
      .round_data_x         (round_data_x),
      .round_data_z         (round_data_z),
      .x_idle               (x_idle),
      .z_idle               (z_idle),
      .x_walk_rd_en         (x_walk_rd_en),
      .x_walk_rd_row        (x_walk_rd_row),
      .x_walk_rd_data       (x_walk_rd_data),
      .z_walk_rd_en         (z_walk_rd_en),
      .z_walk_rd_row        (z_walk_rd_row),
      .z_walk_rd_data       (z_walk_rd_data),
      .x_frame_bits         (x_frame_bits),
      .x_frame_syndrome_bits(x_frame_syndrome_bits),
      .z_frame_bits         (z_frame_bits),
      .z_frame_syndrome_bits(z_frame_syndrome_bits),
      .x_tog_valid          (x_tog_valid),
      .x_tog_qubits         (x_tog_qubits),
      .x_tog_qubit_mask     (x_tog_qubit_mask),
      .z_tog_valid          (z_tog_valid),
      .z_tog_qubits         (z_tog_qubits),
      .z_tog_qubit_mask     (z_tog_qubit_mask),
      .x_room               (x_room),
      .z_room               (z_room),
      .x_ext_wr_valid       (x_ext_wr_valid),
      .z_ext_wr_valid       (z_ext_wr_valid),
      .ext_wr_sub           (ext_wr_sub),
      .ext_wr_index         (ext_wr_index),
      .ext_wr_data          (ext_wr_data),
      .tbl_clear            (tbl_clear),
      .clear_busy           (ro_clear_busy),
      .idle                 (idle),
      .lane_start           (lane_start),
      .lane_round_number    (lane_round_number),
      .lane_round_params    (lane_round_params),
      .lane_round_elapsed   (lane_round_elapsed),
      .x_round_syndrome     (x_round_syndrome),
      .z_round_syndrome     (z_round_syndrome),
      .frame_clear          (frame_clear),
      .ro_valid             (ro_valid),
      .ro_data              (ro_data),
      .ro_lane              (ro_lane),
      .ro_ready             (ro_ready),
      .ev_readout_done      (ev_readout_done)
  );

  assign clear_busy = ro_clear_busy | x_tables_clear_busy | z_tables_clear_busy;

endmodule
