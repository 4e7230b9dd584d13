// Lane hard block with its border registers

module bol_lane_border (
    clk,
    rst_n,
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
    ev_readout_limit
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;

  `include "bol_defs.vh"

  localparam integer WALK_ROW_W = BOL_QUBIT_W - BOL_READOUT_BANK_W;
  localparam integer WALK_DATA_W = BOL_READOUT_BANKS * BOL_Q2C_W;
  localparam integer TOG_QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;
  localparam [BOL_COR_ROOM_W-1:0] CREDITS_FULL = BOL_COR_FIFO_DEPTH[BOL_COR_ROOM_W-1:0];

  input wire clk;
  input wire rst_n;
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
  // Room in the readout decoder's toggle queue, high without the decoder
  input wire ro_room;
  output wire ev_deadline_stop;
  input wire [BOL_BP_BEATS_W-1:0] bp_beats;
  input wire ext_wr_valid;
  input wire [2-1:0] ext_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  input wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  input wire chk_start;
  output wire chk_done;
  output wire chk_violation_valid;
  output wire [4-1:0] chk_violation_kind;
  output wire [4-1:0] chk_violation_detail;
  output wire [BOL_VREG_ENTRY_W-1:0] chk_violation_entry;
  output wire ev_bp_fault;
  // The walk port and the frame outputs serve the readout decoder only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire walk_rd_en;
  input wire [WALK_ROW_W-1:0] walk_rd_row;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WALK_DATA_W-1:0] walk_rd_data;
  output wire [MAX_QUBITS-1:0] frame_bits;
  output wire [MAX_GENS-1:0] frame_syndrome_bits;
  output wire tog_out_valid;
  output wire [TOG_QUBITS_W-1:0] tog_out_qubits;
  output wire [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask;
  output wire ev_readout_limit;

  // Local reset
  // The lane's fan-out of reset starts at this register, so the reset
  // crosses the border as a one-cycle path like every other input.
  reg lane_rst_n_reg;

  always @(posedge clk) begin
    lane_rst_n_reg <= rst_n;
  end

  // Input registers
  reg [BOL_NQ_W-1:0] num_qubits_reg;
  reg [BOL_NG_W-1:0] num_gens_reg;
  reg [BOL_NG_W-1:0] num_checks_reg;
  reg [BOL_BP_BEATS_W-1:0] bp_beats_reg;
  reg tbl_wr_valid_reg;
  reg [2-1:0] tbl_wr_table_reg;
  reg [BOL_QUBIT_W-1:0] tbl_wr_index_reg;
  reg [BOL_ENTRY_W-1:0] tbl_wr_data_reg;
  reg tbl_clear_reg;
  reg frame_clear_reg;
  reg round_start_reg;
  reg [2-1:0] round_kind_reg;
  reg [BOL_ROUND_W-1:0] round_number_reg;
  reg [BOL_PARAMS_W-1:0] round_params_reg;
  reg [BOL_CYCLES_W-1:0] round_elapsed_reg;
  reg [MAX_GENS-1:0] round_syndrome_reg;
  reg cor_release_reg;
  reg ro_room_reg;
  reg ext_wr_valid_reg;
  reg [2-1:0] ext_wr_sub_reg;
  reg [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index_reg;
  reg [BOL_BP_WORD_W-1:0] ext_wr_data_reg;
  reg chk_start_reg;

  always @(posedge clk) begin
    if (!lane_rst_n_reg) begin
      num_qubits_reg <= {BOL_NQ_W{1'b0}};
      num_gens_reg <= {BOL_NG_W{1'b0}};
      num_checks_reg <= {BOL_NG_W{1'b0}};
      bp_beats_reg <= {BOL_BP_BEATS_W{1'b0}};
      tbl_wr_valid_reg <= 1'b0;
      tbl_clear_reg <= 1'b0;
      frame_clear_reg <= 1'b0;
      round_start_reg <= 1'b0;
      cor_release_reg <= 1'b0;
      ro_room_reg <= 1'b0;
      ext_wr_valid_reg <= 1'b0;
      chk_start_reg <= 1'b0;
    end else begin
      num_qubits_reg <= num_qubits;
      num_gens_reg <= num_gens;
      num_checks_reg <= num_checks;
      bp_beats_reg <= bp_beats;
      tbl_wr_valid_reg <= tbl_wr_valid;
      tbl_clear_reg <= tbl_clear;
      frame_clear_reg <= frame_clear;
      round_start_reg <= round_start;
      cor_release_reg <= cor_release;
      ro_room_reg <= ro_room;
      ext_wr_valid_reg <= ext_wr_valid;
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
    round_elapsed_reg <= round_elapsed;
    round_syndrome_reg <= round_syndrome;
    ext_wr_sub_reg <= ext_wr_sub;
    ext_wr_index_reg <= ext_wr_index;
    ext_wr_data_reg <= ext_wr_data;
  end

  // Round layer count
  wire lane_round_window;

  generate
    if (HAS_WINDOW != 0) begin : g_window
      reg round_window_reg;

      always @(posedge clk) begin
        if (!lane_rst_n_reg) begin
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
  wire lane_round_buffer;
  wire lane_soft_valid;
  wire lane_soft_buffer;
  wire [BOL_SOFT_INDEX_W-1:0] lane_soft_index;
  wire [BOL_AXIS_W-1:0] lane_soft_data;

  generate
    if (HAS_SOFT != 0) begin : g_soft
      reg round_buffer_reg;
      reg soft_valid_reg;
      reg soft_buffer_reg;
      reg [BOL_SOFT_INDEX_W-1:0] soft_index_reg;
      reg [BOL_AXIS_W-1:0] soft_data_reg;

      always @(posedge clk) begin
        if (!lane_rst_n_reg) begin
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

  // Output credits
  // The lane counts the free entries of its output FIFO. A beat takes one
  // when it is pushed, and the FIFO returns one through the border for each
  // beat it releases. The readout decoder's queue shuts the room as before.
  wire lane_cor_push;
  reg [BOL_COR_ROOM_W-1:0] credits_reg;

  always @(posedge clk) begin
    if (!lane_rst_n_reg) begin
      credits_reg <= CREDITS_FULL;
    end else if (lane_cor_push && !cor_release_reg) begin
      credits_reg <= credits_reg - 1'b1;
    end else if (cor_release_reg && !lane_cor_push) begin
      credits_reg <= credits_reg + 1'b1;
    end
  end

  wire [BOL_COR_ROOM_W-1:0] lane_room = ro_room_reg ? credits_reg : {BOL_COR_ROOM_W{1'b0}};

  // Decode lane
  wire lane_tbl_clear_busy;
  wire lane_idle;
  wire [BOL_AXIS_W-1:0] lane_cor_beat;
  wire [2-1:0] lane_cor_kind;
  wire lane_ev_deadline_stop;
  wire lane_chk_done;
  wire lane_chk_violation_valid;
  wire [4-1:0] lane_chk_violation_kind;
  wire [4-1:0] lane_chk_violation_detail;
  wire [BOL_VREG_ENTRY_W-1:0] lane_chk_violation_entry;
  wire lane_ev_bp_fault;
  wire lane_ev_readout_limit;
  // The walk port and the frame outputs go unread without the readout
  // decoder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WALK_DATA_W-1:0] lane_walk_rd_data;
  wire [MAX_QUBITS-1:0] lane_frame_bits;
  wire [MAX_GENS-1:0] lane_frame_syndrome_bits;
  wire lane_tog_out_valid;
  wire [TOG_QUBITS_W-1:0] lane_tog_out_qubits;
  wire [BOL_MAX_WEIGHT-1:0] lane_tog_out_qubit_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire lane_walk_rd_en;
  wire [WALK_ROW_W-1:0] lane_walk_rd_row;

  bol_lane #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP     (HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .HAS_WINDOW (HAS_WINDOW),
      .HAS_SOFT   (HAS_SOFT)
  ) u_lane (
      .clk                 (clk),
      .rst_n               (lane_rst_n_reg),
      .num_qubits          (num_qubits_reg),
      .num_gens            (num_gens_reg),
      .num_checks          (num_checks_reg),
      .tbl_wr_valid        (tbl_wr_valid_reg),
      .tbl_wr_table        (tbl_wr_table_reg),
      .tbl_wr_index        (tbl_wr_index_reg),
      .tbl_wr_data         (tbl_wr_data_reg),
      .tbl_clear           (tbl_clear_reg),
      .tbl_clear_busy      (lane_tbl_clear_busy),
      .frame_clear         (frame_clear_reg),
      .round_start         (round_start_reg),
      .round_kind          (round_kind_reg),
      .round_window        (lane_round_window),
      .round_number        (round_number_reg),
      .round_params        (round_params_reg),
      .round_elapsed       (round_elapsed_reg),
      .round_syndrome      (round_syndrome_reg),
      .round_buffer        (lane_round_buffer),
      .soft_valid          (lane_soft_valid),
      .soft_buffer         (lane_soft_buffer),
      .soft_index          (lane_soft_index),
      .soft_data           (lane_soft_data),
      .idle                (lane_idle),
      .cor_push            (lane_cor_push),
      .cor_beat            (lane_cor_beat),
      .cor_kind            (lane_cor_kind),
      .cor_room            (lane_room),
      .ev_deadline_stop    (lane_ev_deadline_stop),
      .bp_beats            (bp_beats_reg),
      .ext_wr_valid        (ext_wr_valid_reg),
      .ext_wr_sub          (ext_wr_sub_reg),
      .ext_wr_index        (ext_wr_index_reg),
      .ext_wr_data         (ext_wr_data_reg),
      .chk_start           (chk_start_reg),
      .chk_done            (lane_chk_done),
      .chk_violation_valid (lane_chk_violation_valid),
      .chk_violation_kind  (lane_chk_violation_kind),
      .chk_violation_detail(lane_chk_violation_detail),
      .chk_violation_entry (lane_chk_violation_entry),
      .ev_bp_fault         (lane_ev_bp_fault),
      .walk_rd_en          (lane_walk_rd_en),
      .walk_rd_row         (lane_walk_rd_row),
      .walk_rd_data        (lane_walk_rd_data),
      .frame_bits          (lane_frame_bits),
      .frame_syndrome_bits (lane_frame_syndrome_bits),
      .tog_out_valid       (lane_tog_out_valid),
      .tog_out_qubits      (lane_tog_out_qubits),
      .tog_out_qubit_mask  (lane_tog_out_qubit_mask),
      .ev_readout_limit    (lane_ev_readout_limit)
  );

  // Output registers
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
    if (!lane_rst_n_reg) begin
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

  // Readout border
  // Only the readout decoder reads the walk port, the frame and the
  // toggles, so a build without it has none of their registers.
  generate
    if (HAS_READOUT != 0) begin : g_readout
      reg walk_rd_en_reg;
      reg [WALK_ROW_W-1:0] walk_rd_row_reg;
      reg [WALK_DATA_W-1:0] walk_rd_data_reg;
      reg [MAX_QUBITS-1:0] frame_bits_reg;
      reg [MAX_GENS-1:0] frame_syndrome_bits_reg;
      reg tog_out_valid_reg;
      reg [TOG_QUBITS_W-1:0] tog_out_qubits_reg;
      reg [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask_reg;

      always @(posedge clk) begin
        if (!lane_rst_n_reg) begin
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
