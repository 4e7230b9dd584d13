// Shared side of a lane border

module bol_lane_link (
    clk,
    rst_n,
    rst_n_in,
    num_qubits,
    num_gens,
    num_checks,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    tbl_clear,
    tbl_clear_busy,
    frame_clear,
    round_start,
    round_kind,
    round_window,
    round_number,
    round_params,
    round_elapsed,
    round_syndrome,
    round_buffer,
    soft_valid,
    soft_buffer,
    soft_index,
    soft_data,
    idle,
    cor_push,
    cor_beat,
    cor_kind,
    cor_release,
    ro_room,
    ev_deadline_stop,
    bp_beats,
    ext_wr_valid,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry,
    ev_bp_fault,
    walk_rd_en,
    walk_rd_row,
    walk_rd_data,
    frame_bits,
    frame_syndrome_bits,
    tog_out_valid,
    tog_out_qubits,
    tog_out_qubit_mask,
    ev_readout_limit,
    lane_rst_n,
    lane_num_qubits,
    lane_num_gens,
    lane_num_checks,
    lane_tbl_wr_valid,
    lane_tbl_wr_table,
    lane_tbl_wr_index,
    lane_tbl_wr_data,
    lane_tbl_clear,
    lane_tbl_clear_busy,
    lane_frame_clear,
    lane_round_start,
    lane_round_kind,
    lane_round_window,
    lane_round_number,
    lane_round_params,
    lane_round_elapsed,
    lane_round_syndrome,
    lane_round_buffer,
    lane_soft_valid,
    lane_soft_buffer,
    lane_soft_index,
    lane_soft_data,
    lane_idle,
    lane_cor_push,
    lane_cor_beat,
    lane_cor_kind,
    lane_cor_release,
    lane_ro_room,
    lane_ev_deadline_stop,
    lane_bp_beats,
    lane_ext_wr_valid,
    lane_ext_wr_sub,
    lane_ext_wr_index,
    lane_ext_wr_data,
    lane_chk_start,
    lane_chk_done,
    lane_chk_violation_valid,
    lane_chk_violation_kind,
    lane_chk_violation_detail,
    lane_chk_violation_entry,
    lane_ev_bp_fault,
    lane_walk_rd_en,
    lane_walk_rd_row,
    lane_walk_rd_data,
    lane_frame_bits,
    lane_frame_syndrome_bits,
    lane_tog_out_valid,
    lane_tog_out_qubits,
    lane_tog_out_qubit_mask,
    lane_ev_readout_limit
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WALK_ROW_W = BOL_QUBIT_W - BOL_READOUT_BANK_W;
  localparam integer WALK_DATA_W = BOL_READOUT_BANKS * BOL_Q2C_W;
  localparam integer TOG_QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;
  localparam [BOL_CYCLES_W-1:0] CYCLES_MAX = {BOL_CYCLES_W{1'b1}};
  localparam [BOL_CYCLES_W-1:0] BORDER_IN_CYCLES = BOL_BORDER_IN[BOL_CYCLES_W-1:0];
  localparam [BOL_CYCLES_W-1:0] ELAPSED_LAST = CYCLES_MAX - BORDER_IN_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire rst_n_in;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] num_gens;
  input wire [BOL_NG_W-1:0] num_checks;
  input wire tbl_wr_valid;
  input wire [2-1:0] tbl_wr_table;
  input wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  input wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  input wire tbl_clear;
  output wire tbl_clear_busy;
  input wire frame_clear;
  input wire round_start;
  input wire [2-1:0] round_kind;
  // A build without the window leaves the layer count unread
  /* verilator lint_off UNUSEDSIGNAL */
  input wire round_window;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BOL_ROUND_W-1:0] round_number;
  input wire [BOL_PARAMS_W-1:0] round_params;
  input wire [BOL_CYCLES_W-1:0] round_elapsed;
  input wire [MAX_GENS-1:0] round_syndrome;
  // A build without soft reliabilities leaves the soft port unread
  /* verilator lint_off UNUSEDSIGNAL */
  input wire round_buffer;
  input wire soft_valid;
  input wire soft_buffer;
  input wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  input wire [BOL_AXIS_W-1:0] soft_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire idle;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire [2-1:0] cor_kind;
  input wire cor_release;
  input wire ro_room;
  output wire ev_deadline_stop;
  // The BP table bus crosses only in a build with BP, and the walk port in
  // one with the readout decoder
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_BP_BEATS_W-1:0] bp_beats;
  input wire ext_wr_valid;
  input wire [2-1:0] ext_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  input wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  input wire walk_rd_en;
  input wire [WALK_ROW_W-1:0] walk_rd_row;
  input wire [WALK_DATA_W-1:0] lane_walk_rd_data;
  input wire [MAX_QUBITS-1:0] lane_frame_bits;
  input wire [MAX_GENS-1:0] lane_frame_syndrome_bits;
  input wire lane_tog_out_valid;
  input wire [TOG_QUBITS_W-1:0] lane_tog_out_qubits;
  input wire [BOL_MAX_WEIGHT-1:0] lane_tog_out_qubit_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chk_start;
  output wire chk_done;
  output wire chk_violation_valid;
  output wire [4-1:0] chk_violation_kind;
  output wire [4-1:0] chk_violation_detail;
  output wire [BOL_VREG_ENTRY_W-1:0] chk_violation_entry;
  output wire ev_bp_fault;
  output wire [WALK_DATA_W-1:0] walk_rd_data;
  output wire [MAX_QUBITS-1:0] frame_bits;
  output wire [MAX_GENS-1:0] frame_syndrome_bits;
  output wire tog_out_valid;
  output wire [TOG_QUBITS_W-1:0] tog_out_qubits;
  output wire [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask;
  output wire ev_readout_limit;
  output wire lane_rst_n;
  output wire [BOL_NQ_W-1:0] lane_num_qubits;
  output wire [BOL_NG_W-1:0] lane_num_gens;
  output wire [BOL_NG_W-1:0] lane_num_checks;
  output wire lane_tbl_wr_valid;
  output wire [2-1:0] lane_tbl_wr_table;
  output wire [BOL_QUBIT_W-1:0] lane_tbl_wr_index;
  output wire [BOL_ENTRY_W-1:0] lane_tbl_wr_data;
  output wire lane_tbl_clear;
  input wire lane_tbl_clear_busy;
  output wire lane_frame_clear;
  output wire lane_round_start;
  output wire [2-1:0] lane_round_kind;
  output wire lane_round_window;
  output wire [BOL_ROUND_W-1:0] lane_round_number;
  output wire [BOL_PARAMS_W-1:0] lane_round_params;
  output wire [BOL_CYCLES_W-1:0] lane_round_elapsed;
  output wire [MAX_GENS-1:0] lane_round_syndrome;
  output wire lane_round_buffer;
  output wire lane_soft_valid;
  output wire lane_soft_buffer;
  output wire [BOL_SOFT_INDEX_W-1:0] lane_soft_index;
  output wire [BOL_AXIS_W-1:0] lane_soft_data;
  input wire lane_idle;
  input wire lane_cor_push;
  input wire [BOL_AXIS_W-1:0] lane_cor_beat;
  input wire [2-1:0] lane_cor_kind;
  output wire lane_cor_release;
  output wire lane_ro_room;
  input wire lane_ev_deadline_stop;
  output wire [BOL_BP_BEATS_W-1:0] lane_bp_beats;
  output wire lane_ext_wr_valid;
  output wire [2-1:0] lane_ext_wr_sub;
  output wire [BOL_TBL_EXT_INDEX_W-1:0] lane_ext_wr_index;
  output wire [BOL_BP_WORD_W-1:0] lane_ext_wr_data;
  output wire lane_chk_start;
  input wire lane_chk_done;
  input wire lane_chk_violation_valid;
  input wire [4-1:0] lane_chk_violation_kind;
  input wire [4-1:0] lane_chk_violation_detail;
  input wire [BOL_VREG_ENTRY_W-1:0] lane_chk_violation_entry;
  input wire lane_ev_bp_fault;
  output wire lane_walk_rd_en;
  output wire [WALK_ROW_W-1:0] lane_walk_rd_row;
  input wire lane_ev_readout_limit;

  // Lane reset
  // The lane takes its reset from this register and then from its own, so
  // it leaves reset two cycles after the port's reset ends. This register
  // and every other one towards the lane is kept: the two links load the
  // same values, and synthesis would otherwise join them into one flop that
  // drives both lanes from one side of the die.
  (* keep *) reg lane_rst_n_reg;

  always @(posedge clk) begin
    lane_rst_n_reg <= rst_n_in;
  end

  // Count the border's input cycles into the round's elapsed time
  wire [BOL_CYCLES_W-1:0] elapsed_ahead = round_elapsed > ELAPSED_LAST ? CYCLES_MAX :
      round_elapsed + BORDER_IN_CYCLES;

  // Registers towards the lane
  // Flags reset to no request and no room.
  (* keep *) reg [BOL_NQ_W-1:0] num_qubits_reg;
  (* keep *) reg [BOL_NG_W-1:0] num_gens_reg;
  (* keep *) reg [BOL_NG_W-1:0] num_checks_reg;
  (* keep *) reg tbl_wr_valid_reg;
  (* keep *) reg [2-1:0] tbl_wr_table_reg;
  (* keep *) reg [BOL_QUBIT_W-1:0] tbl_wr_index_reg;
  (* keep *) reg [BOL_ENTRY_W-1:0] tbl_wr_data_reg;
  (* keep *) reg tbl_clear_reg;
  (* keep *) reg frame_clear_reg;
  (* keep *) reg round_start_reg;
  (* keep *) reg [2-1:0] round_kind_reg;
  (* keep *) reg [BOL_ROUND_W-1:0] round_number_reg;
  (* keep *) reg [BOL_PARAMS_W-1:0] round_params_reg;
  (* keep *) reg [BOL_CYCLES_W-1:0] round_elapsed_reg;
  (* keep *) reg [MAX_GENS-1:0] round_syndrome_reg;
  (* keep *) reg cor_release_reg;
  (* keep *) reg ro_room_reg;
  (* keep *) reg chk_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      num_qubits_reg <= {BOL_NQ_W{1'b0}};
      num_gens_reg <= {BOL_NG_W{1'b0}};
      num_checks_reg <= {BOL_NG_W{1'b0}};
      tbl_wr_valid_reg <= 1'b0;
      tbl_clear_reg <= 1'b0;
      frame_clear_reg <= 1'b0;
      round_start_reg <= 1'b0;
      cor_release_reg <= 1'b0;
      ro_room_reg <= 1'b0;
      chk_start_reg <= 1'b0;
    end else begin
      num_qubits_reg <= num_qubits;
      num_gens_reg <= num_gens;
      num_checks_reg <= num_checks;
      tbl_wr_valid_reg <= tbl_wr_valid;
      tbl_clear_reg <= tbl_clear;
      frame_clear_reg <= frame_clear;
      round_start_reg <= round_start;
      cor_release_reg <= cor_release;
      ro_room_reg <= ro_room;
      chk_start_reg <= chk_start;
    end
  end

  always @(posedge clk) begin
    tbl_wr_table_reg <= tbl_wr_table;
    tbl_wr_index_reg <= tbl_wr_index;
    tbl_wr_data_reg <= tbl_wr_data;
    round_kind_reg <= round_kind;
    round_number_reg <= round_number;
    round_params_reg <= round_params;
    round_elapsed_reg <= elapsed_ahead;
    round_syndrome_reg <= round_syndrome;
  end

  // Registers from the lane
  // Flags reset to busy and to no request.
  reg tbl_clear_busy_reg;
  reg idle_reg;
  reg cor_push_reg;
  reg [BOL_AXIS_W-1:0] cor_beat_reg;
  reg [2-1:0] cor_kind_reg;
  reg ev_deadline_stop_reg;
  reg chk_done_reg;
  reg chk_violation_valid_reg;
  reg [4-1:0] chk_violation_kind_reg;
  reg [4-1:0] chk_violation_detail_reg;
  reg [BOL_VREG_ENTRY_W-1:0] chk_violation_entry_reg;
  reg ev_bp_fault_reg;
  reg ev_readout_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_clear_busy_reg <= 1'b0;
      idle_reg <= 1'b0;
      cor_push_reg <= 1'b0;
      ev_deadline_stop_reg <= 1'b0;
      chk_done_reg <= 1'b0;
      chk_violation_valid_reg <= 1'b0;
      ev_bp_fault_reg <= 1'b0;
      ev_readout_limit_reg <= 1'b0;
    end else begin
      tbl_clear_busy_reg <= lane_tbl_clear_busy;
      idle_reg <= lane_idle;
      cor_push_reg <= lane_cor_push;
      ev_deadline_stop_reg <= lane_ev_deadline_stop;
      chk_done_reg <= lane_chk_done;
      chk_violation_valid_reg <= lane_chk_violation_valid;
      ev_bp_fault_reg <= lane_ev_bp_fault;
      ev_readout_limit_reg <= lane_ev_readout_limit;
    end
  end

  always @(posedge clk) begin
    cor_beat_reg <= lane_cor_beat;
    cor_kind_reg <= lane_cor_kind;
    chk_violation_kind_reg <= lane_chk_violation_kind;
    chk_violation_detail_reg <= lane_chk_violation_detail;
    chk_violation_entry_reg <= lane_chk_violation_entry;
  end

  assign lane_rst_n = lane_rst_n_reg;
  assign lane_num_qubits = num_qubits_reg;
  assign lane_num_gens = num_gens_reg;
  assign lane_num_checks = num_checks_reg;
  assign lane_tbl_wr_valid = tbl_wr_valid_reg;
  assign lane_tbl_wr_table = tbl_wr_table_reg;
  assign lane_tbl_wr_index = tbl_wr_index_reg;
  assign lane_tbl_wr_data = tbl_wr_data_reg;
  assign lane_tbl_clear = tbl_clear_reg;
  assign lane_frame_clear = frame_clear_reg;
  assign lane_round_start = round_start_reg;
  assign lane_round_kind = round_kind_reg;
  assign lane_round_number = round_number_reg;
  assign lane_round_params = round_params_reg;
  assign lane_round_elapsed = round_elapsed_reg;
  assign lane_round_syndrome = round_syndrome_reg;
  assign lane_cor_release = cor_release_reg;
  assign lane_ro_room = ro_room_reg;
  assign lane_chk_start = chk_start_reg;

  assign tbl_clear_busy = tbl_clear_busy_reg;
  assign idle = idle_reg;
  assign cor_push = cor_push_reg;
  assign cor_beat = cor_beat_reg;
  assign cor_kind = cor_kind_reg;
  assign ev_deadline_stop = ev_deadline_stop_reg;
  assign chk_done = chk_done_reg;
  assign chk_violation_valid = chk_violation_valid_reg;
  assign chk_violation_kind = chk_violation_kind_reg;
  assign chk_violation_detail = chk_violation_detail_reg;
  assign chk_violation_entry = chk_violation_entry_reg;
  assign ev_bp_fault = ev_bp_fault_reg;
  assign ev_readout_limit = ev_readout_limit_reg;

  // Round layer count
  generate
    if (HAS_WINDOW != 0) begin : g_window
      (* keep *) reg round_window_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          round_window_reg <= 1'b0;
        end else begin
          round_window_reg <= round_window;
        end
      end

      assign lane_round_window = round_window_reg;
    end else begin : g_single
      assign lane_round_window = 1'b0;
    end
  endgenerate

  // Soft port
  generate
    if (HAS_SOFT != 0) begin : g_soft
      (* keep *) reg round_buffer_reg;
      (* keep *) reg soft_valid_reg;
      (* keep *) reg soft_buffer_reg;
      (* keep *) reg [BOL_SOFT_INDEX_W-1:0] soft_index_reg;
      (* keep *) reg [BOL_AXIS_W-1:0] soft_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          soft_valid_reg <= 1'b0;
        end else begin
          soft_valid_reg <= soft_valid;
        end
      end

      always @(posedge clk) begin
        round_buffer_reg <= round_buffer;
        soft_buffer_reg <= soft_buffer;
        soft_index_reg <= soft_index;
        soft_data_reg <= soft_data;
      end

      assign lane_round_buffer = round_buffer_reg;
      assign lane_soft_valid = soft_valid_reg;
      assign lane_soft_buffer = soft_buffer_reg;
      assign lane_soft_index = soft_index_reg;
      assign lane_soft_data = soft_data_reg;
    end else begin : g_hard
      assign lane_round_buffer = 1'b0;
      assign lane_soft_valid = 1'b0;
      assign lane_soft_buffer = 1'b0;
      assign lane_soft_index = {BOL_SOFT_INDEX_W{1'b0}};
      assign lane_soft_data = {BOL_AXIS_W{1'b0}};
    end
  endgenerate

  // BP table bus
  generate
    if (HAS_BP != 0) begin : g_bp
      (* keep *) reg [BOL_BP_BEATS_W-1:0] bp_beats_reg;
      (* keep *) reg ext_wr_valid_reg;
      (* keep *) reg [2-1:0] ext_wr_sub_reg;
      (* keep *) reg [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index_reg;
      (* keep *) reg [BOL_BP_WORD_W-1:0] ext_wr_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bp_beats_reg <= {BOL_BP_BEATS_W{1'b0}};
          ext_wr_valid_reg <= 1'b0;
        end else begin
          bp_beats_reg <= bp_beats;
          ext_wr_valid_reg <= ext_wr_valid;
        end
      end

      always @(posedge clk) begin
        ext_wr_sub_reg   <= ext_wr_sub;
        ext_wr_index_reg <= ext_wr_index;
        ext_wr_data_reg  <= ext_wr_data;
      end

      assign lane_bp_beats = bp_beats_reg;
      assign lane_ext_wr_valid = ext_wr_valid_reg;
      assign lane_ext_wr_sub = ext_wr_sub_reg;
      assign lane_ext_wr_index = ext_wr_index_reg;
      assign lane_ext_wr_data = ext_wr_data_reg;
    end else begin : g_no_bp
      assign lane_bp_beats = {BOL_BP_BEATS_W{1'b0}};
      assign lane_ext_wr_valid = 1'b0;
      assign lane_ext_wr_sub = 2'd0;
      assign lane_ext_wr_index = {BOL_TBL_EXT_INDEX_W{1'b0}};
      assign lane_ext_wr_data = {BOL_BP_WORD_W{1'b0}};
    end
  endgenerate

  // Readout border
  generate
    if (HAS_READOUT != 0) begin : g_readout
      (* keep *) reg walk_rd_en_reg;
      (* keep *) reg [WALK_ROW_W-1:0] walk_rd_row_reg;
      reg [WALK_DATA_W-1:0] walk_rd_data_reg;
      reg [MAX_QUBITS-1:0] frame_bits_reg;
      reg [MAX_GENS-1:0] frame_syndrome_bits_reg;
      reg tog_out_valid_reg;
      reg [TOG_QUBITS_W-1:0] tog_out_qubits_reg;
      reg [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          walk_rd_en_reg <= 1'b0;
          tog_out_valid_reg <= 1'b0;
        end else begin
          walk_rd_en_reg <= walk_rd_en;
          tog_out_valid_reg <= lane_tog_out_valid;
        end
      end

      always @(posedge clk) begin
        walk_rd_row_reg <= walk_rd_row;
        walk_rd_data_reg <= lane_walk_rd_data;
        frame_bits_reg <= lane_frame_bits;
        frame_syndrome_bits_reg <= lane_frame_syndrome_bits;
        tog_out_qubits_reg <= lane_tog_out_qubits;
        tog_out_qubit_mask_reg <= lane_tog_out_qubit_mask;
      end

      assign lane_walk_rd_en = walk_rd_en_reg;
      assign lane_walk_rd_row = walk_rd_row_reg;
      assign walk_rd_data = walk_rd_data_reg;
      assign frame_bits = frame_bits_reg;
      assign frame_syndrome_bits = frame_syndrome_bits_reg;
      assign tog_out_valid = tog_out_valid_reg;
      assign tog_out_qubits = tog_out_qubits_reg;
      assign tog_out_qubit_mask = tog_out_qubit_mask_reg;
    end else begin : g_no_readout
      assign lane_walk_rd_en = 1'b0;
      assign lane_walk_rd_row = {WALK_ROW_W{1'b0}};
      assign walk_rd_data = {WALK_DATA_W{1'b0}};
      assign frame_bits = {MAX_QUBITS{1'b0}};
      assign frame_syndrome_bits = {MAX_GENS{1'b0}};
      assign tog_out_valid = 1'b0;
      assign tog_out_qubits = {TOG_QUBITS_W{1'b0}};
      assign tog_out_qubit_mask = {BOL_MAX_WEIGHT{1'b0}};
    end
  endgenerate

endmodule
