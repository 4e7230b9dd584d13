// Code table loader

module bol_table_loader (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    load_mode,
    clear_start,
    clear_busy,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    tables_touched,
    commit_request,
    commit_done,
    commit_violation,
    commit_unwritten,
    violation_valid,
    violation,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    ext_wr_valid,
    ext_wr_lane,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer AXI_ID_W = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

  // Most constants of the shared header belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input wire [8-1:0] s_axi_awlen;
  input wire [3-1:0] s_axi_awsize;
  input wire [2-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [64-1:0] s_axi_wdata;
  input wire [8-1:0] s_axi_wstrb;
  // The burst ends on the beat count from awlen, and the bound checker
  // compares that count with wlast.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire load_mode;
  input wire clear_start;
  input wire clear_busy;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_gens;
  input wire [BOL_NG_W-1:0] z_gens;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire tables_touched;
  input wire commit_request;
  output wire commit_done;
  output wire commit_violation;
  output wire commit_unwritten;
  output wire violation_valid;
  output wire [32-1:0] violation;
  output wire [2-1:0] tbl_wr_valid;
  output wire [2-1:0] tbl_wr_table;
  output wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  output wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  output wire ext_wr_valid;
  output wire ext_wr_lane;
  output wire [2-1:0] ext_wr_sub;
  output wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  output wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  output wire [2-1:0] chk_start;
  input wire [2-1:0] chk_done;
  input wire [2-1:0] chk_violation_valid;
  input wire [2*4-1:0] chk_violation_kind;
  input wire [2*4-1:0] chk_violation_detail;
  input wire [2*BOL_VREG_ENTRY_W-1:0] chk_violation_entry;

  // AXI codes
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_WORD = 3'd3;
  localparam [7:0] STRB_FULL = 8'hFF;

  // Address fields
  localparam integer WORD_LSB = 3;
  localparam integer INDEX_MSB = BOL_TBL_TABLE_LSB - 1;
  localparam integer WIDE_INDEX_W = BOL_TBL_TABLE_LSB - WORD_LSB - BOL_TBL_QUBIT_WORDS_LOG2;
  localparam integer WORD_W = BOL_TBL_GEN_WORDS_LOG2;
  localparam [BOL_TBL_ADDR_W-1:0] WORD_BYTES = 8;
  localparam [WIDE_INDEX_W-1:0] GEN_ENTRIES = MAX_GENS[WIDE_INDEX_W-1:0];
  localparam [WIDE_INDEX_W-1:0] QUBIT_ENTRIES = MAX_QUBITS[WIDE_INDEX_W-1:0];
  localparam [WORD_W-1:0] GEN_LAST = BOL_TBL_GEN_LAST_WORD[WORD_W-1:0];
  localparam [WORD_W-1:0] CHECK_LAST = BOL_TBL_CHECK_LAST_WORD[WORD_W-1:0];
  localparam [WORD_W-1:0] QUBIT_LAST = BOL_TBL_QUBIT_LAST_WORD[WORD_W-1:0];
  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;
  localparam [INDEX_W-1:0] PLACE_ENTRIES = MAX_QUBITS[INDEX_W-1:0];
  localparam integer MASK_WORDS = MAX_LOGICALS / BOL_LOGICAL_WORD_W;
  localparam integer MASK_WORD_W = BOL_LOGICAL_WORD_SEL_W + 1;
  localparam [MASK_WORD_W-1:0] MASK_WORD_LIMIT = MASK_WORDS[MASK_WORD_W-1:0];
  localparam [BOL_NQ_W-1:0] MASK_QUBIT_LIMIT = MAX_QUBITS[BOL_NQ_W-1:0];

  // Entry field limits
  localparam [BOL_WEIGHT_W-1:0] WEIGHT_LIMIT = BOL_MAX_WEIGHT[BOL_WEIGHT_W-1:0];
  localparam [BOL_ADJ_COUNT_W-1:0] ADJ_LIMIT = BOL_MAX_ADJ[BOL_ADJ_COUNT_W-1:0];
  localparam [BOL_CHECK_GENS_W-1:0] CHECK_GENS_LIMIT = BOL_MAX_CHECK_GENS[BOL_CHECK_GENS_W-1:0];
  localparam [BOL_QUBIT_CHECKS_W-1:0] QUBIT_CHECKS_LIMIT = BOL_MAX_QUBIT_CHECKS[BOL_QUBIT_CHECKS_W-1:0];
  localparam integer DEGREE_W = BOL_ADJ_COUNT_W;
  localparam [DEGREE_W-1:0] DEGREE_LIMIT = BOL_MAX_QUBIT_CHECKS[DEGREE_W-1:0];

  // Violation register fields
  localparam integer VIOL_GAP_W = BOL_VREG_SUB_LSB - BOL_VREG_ENTRY_W;

  // Written-bit scan
  localparam integer SCAN_W = 64;
  localparam integer SCAN_LOG2 = 6;
  localparam integer GEN_CHUNKS = (MAX_GENS + SCAN_W - 1) / SCAN_W;
  localparam integer QUBIT_CHUNKS = (MAX_QUBITS + SCAN_W - 1) / SCAN_W;
  localparam integer SCAN_CHUNKS = (QUBIT_CHUNKS > GEN_CHUNKS) ? QUBIT_CHUNKS : GEN_CHUNKS;
  localparam integer SCAN_BITS = SCAN_CHUNKS * SCAN_W;
  localparam integer CHUNK_W = (SCAN_CHUNKS > 1) ? $clog2(SCAN_CHUNKS) : 1;
  localparam integer LIMIT_HI_W = BOL_NQ_W - SCAN_LOG2;
  localparam integer SCAN_LAST = SCAN_CHUNKS - 1;
  localparam [CHUNK_W-1:0] CHUNK_LAST = SCAN_LAST[CHUNK_W-1:0];

  // Written-bit positions
  localparam integer SLOT_W = BOL_QUBIT_W + 2;
  localparam integer GEN_SLOT_W = $clog2(2 * MAX_GENS);
  localparam integer QUBIT_SLOT_W = $clog2(2 * MAX_QUBITS);
  localparam [SLOT_W-1:0] GEN_LANE_BASE = MAX_GENS[SLOT_W-1:0];
  localparam [SLOT_W-1:0] QUBIT_LANE_BASE = MAX_QUBITS[SLOT_W-1:0];

  // Commit states
  localparam [2:0] COMMIT_IDLE = 3'd0;
  localparam [2:0] COMMIT_DRAIN = 3'd1;
  localparam [2:0] COMMIT_SCAN = 3'd2;
  localparam [2:0] COMMIT_REPORT = 3'd3;
  localparam [2:0] COMMIT_DONE = 3'd4;
  localparam [2:0] COMMIT_SETTLE = 3'd5;
  localparam [2:0] COMMIT_CHECK = 3'd6;
  localparam [2:0] COMMIT_RECORD = 3'd7;

  // Burst state
  reg burst_active_reg;
  reg [AXI_ID_W-1:0] burst_id_reg;
  reg [BOL_TBL_ADDR_W-1:0] beat_addr_reg;
  reg [7:0] beats_left_reg;
  reg burst_bad_reg;
  reg resp_err_reg;
  reg bvalid_reg;
  reg clear_hold_reg;
  reg touched_reg;

  // Staging entry
  reg stage_valid_reg;
  reg stage_lane_reg;
  reg [1:0] stage_table_reg;
  reg [INDEX_W-1:0] stage_index_reg;
  reg [WORD_W-1:0] stage_word_reg;
  reg [BOL_ENTRY_W-1:0] stage_data_reg;
  reg [BOL_ENTRY_W-1:0] stage_data_next;

  // Check pipeline
  reg p1_valid_reg;
  reg p1_order_reg;
  reg p1_lane_reg;
  reg [1:0] p1_table_reg;
  reg [1:0] p1_sub_reg;
  reg [INDEX_W-1:0] p1_index_reg;
  reg [BOL_ENTRY_W-1:0] p1_data_reg;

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

  // Table write bus
  reg [1:0] wr_valid_reg;
  reg [1:0] wr_table_reg;
  reg [BOL_QUBIT_W-1:0] wr_index_reg;
  reg [BOL_ENTRY_W-1:0] wr_data_reg;
  reg ext_valid_reg;
  reg ext_lane_reg;
  reg [1:0] ext_sub_reg;
  reg [INDEX_W-1:0] ext_index_reg;
  reg [BOL_BP_WORD_W-1:0] ext_data_reg;

  // Violation and written bits
  reg [31:0] violation_reg;
  reg [2*MAX_GENS-1:0] gen_written_reg;
  reg [2*MAX_GENS-1:0] check_written_reg;
  reg [2*MAX_QUBITS-1:0] qubit_written_reg;

  // Commit evaluation
  reg [2:0] commit_state_reg;
  reg [CHUNK_W-1:0] scan_chunk_reg;
  reg unwritten_reg;
  reg commit_done_reg;
  reg commit_violation_reg;
  reg commit_unwritten_reg;
  reg [1:0] chk_start_reg;
  reg [1:0] chk_seen_reg;
  reg [1:0] chk_found_reg;
  reg [2*4-1:0] chk_kind_reg;
  reg [2*4-1:0] chk_detail_reg;
  reg [2*BOL_VREG_ENTRY_W-1:0] chk_entry_reg;

  // Handshakes
  wire commit_idle = commit_state_reg == COMMIT_IDLE;
  wire aw_ready = rst_n && !burst_active_reg && !clear_start && !clear_busy && !clear_hold_reg;
  wire w_ready = rst_n && burst_active_reg && !bvalid_reg && commit_idle;
  wire aw_fire = s_axi_awvalid && aw_ready;
  wire w_fire = s_axi_wvalid && w_ready;
  wire b_fire = bvalid_reg && s_axi_bready;

  assign s_axi_awready = aw_ready;
  assign s_axi_wready = w_ready;
  assign s_axi_bvalid = rst_n && bvalid_reg;
  assign s_axi_bid = burst_id_reg;
  assign s_axi_bresp = resp_err_reg ? RESP_SLVERR : RESP_OKAY;

  // Hold the address channel from the clear until load mode
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_hold_reg <= 1'b0;
    end else if (clear_start) begin
      clear_hold_reg <= 1'b1;
    end else if (load_mode && !clear_busy) begin
      clear_hold_reg <= 1'b0;
    end
  end

  // Decode beat address
  wire beat_lane = beat_addr_reg[BOL_TBL_LANE_BIT];
  wire [1:0] beat_table = beat_addr_reg[BOL_TBL_TABLE_LSB+:2];
  wire [1:0] beat_sub = beat_addr_reg[BOL_TBL_SUB_LSB+:2];
  reg [WIDE_INDEX_W-1:0] beat_wide_index;
  reg [WORD_W-1:0] beat_word;
  reg [WORD_W-1:0] beat_last_word;
  reg beat_beyond;
  reg ext_beyond;

  // Refuse extended words outside the build
  // A logical mask entry is qubit * 4 + word, whatever the operator limit.
  wire [BOL_NQ_W-1:0] mask_qubit = {
    1'b0, beat_addr_reg[BOL_TBL_SUB_LSB-1:WORD_LSB+BOL_LOGICAL_WORD_SEL_W]
  };
  wire [MASK_WORD_W-1:0] mask_word = {1'b0, beat_addr_reg[WORD_LSB+:BOL_LOGICAL_WORD_SEL_W]};
  wire [INDEX_W-1:0] ext_index = beat_addr_reg[BOL_TBL_SUB_LSB-1:WORD_LSB];

  always @* begin
    case (beat_sub)
      BOL_SUB_PLACEMENT: ext_beyond = (HAS_BP == 0) || (ext_index >= PLACE_ENTRIES);
      BOL_SUB_SCHEDULE: ext_beyond = HAS_BP == 0;
      BOL_SUB_LOGICAL: begin
        ext_beyond = (HAS_READOUT == 0) || (mask_word >= MASK_WORD_LIMIT) ||
            (mask_qubit >= MASK_QUBIT_LIMIT);
      end
      default: ext_beyond = 1'b1;
    endcase
  end

  always @* begin
    beat_wide_index = {WIDE_INDEX_W{1'b0}};
    beat_word = {WORD_W{1'b0}};
    beat_last_word = GEN_LAST;
    beat_beyond = 1'b1;
    case (beat_table)
      BOL_TABLE_GEN: begin
        beat_wide_index = {
          {(BOL_TBL_GEN_WORDS_LOG2 - BOL_TBL_QUBIT_WORDS_LOG2) {1'b0}},
          beat_addr_reg[INDEX_MSB:WORD_LSB+BOL_TBL_GEN_WORDS_LOG2]
        };
        beat_word = beat_addr_reg[WORD_LSB+:BOL_TBL_GEN_WORDS_LOG2];
        beat_last_word = GEN_LAST;
        beat_beyond = beat_wide_index >= GEN_ENTRIES;
      end
      BOL_TABLE_CHECK: begin
        beat_wide_index = {
          {(BOL_TBL_CHECK_WORDS_LOG2 - BOL_TBL_QUBIT_WORDS_LOG2) {1'b0}},
          beat_addr_reg[INDEX_MSB:WORD_LSB+BOL_TBL_CHECK_WORDS_LOG2]
        };
        beat_word = {
          {(WORD_W - BOL_TBL_CHECK_WORDS_LOG2) {1'b0}},
          beat_addr_reg[WORD_LSB+:BOL_TBL_CHECK_WORDS_LOG2]
        };
        beat_last_word = CHECK_LAST;
        beat_beyond = beat_wide_index >= GEN_ENTRIES;
      end
      BOL_TABLE_QUBIT: begin
        beat_wide_index = beat_addr_reg[INDEX_MSB:WORD_LSB+BOL_TBL_QUBIT_WORDS_LOG2];
        beat_word = {
          {(WORD_W - BOL_TBL_QUBIT_WORDS_LOG2) {1'b0}},
          beat_addr_reg[WORD_LSB+:BOL_TBL_QUBIT_WORDS_LOG2]
        };
        beat_last_word = QUBIT_LAST;
        beat_beyond = beat_wide_index >= QUBIT_ENTRIES;
      end
      default: begin
        beat_wide_index = ext_index;
        beat_last_word = {WORD_W{1'b0}};
        beat_beyond = ext_beyond;
      end
    endcase
  end

  wire [INDEX_W-1:0] beat_index = beat_wide_index;

  // Classify beat
  wire beat_drop = !load_mode || burst_bad_reg || (s_axi_wstrb != STRB_FULL) || beat_beyond ||
      (beat_word > beat_last_word);
  wire beat_take = w_fire && !beat_drop && !clear_start;
  wire beat_first = beat_word == {WORD_W{1'b0}};
  wire beat_next = stage_valid_reg && (stage_lane_reg == beat_lane) &&
      (stage_table_reg == beat_table) && (stage_index_reg == beat_index) &&
      (stage_word_reg == beat_word);
  wire beat_fits = beat_first || beat_next;
  wire beat_complete = beat_take && beat_fits && (beat_word == beat_last_word);
  wire beat_order_bad = beat_take && !beat_fits;

  // Track burst
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_active_reg <= 1'b0;
      burst_id_reg <= {AXI_ID_W{1'b0}};
      beat_addr_reg <= {BOL_TBL_ADDR_W{1'b0}};
      beats_left_reg <= 8'd0;
      burst_bad_reg <= 1'b0;
      resp_err_reg <= 1'b0;
      bvalid_reg <= 1'b0;
    end else begin
      if (aw_fire) begin
        burst_active_reg <= 1'b1;
        burst_id_reg <= s_axi_awid;
        beat_addr_reg <= s_axi_awaddr;
        beats_left_reg <= s_axi_awlen;
        burst_bad_reg <= (s_axi_awburst != BURST_INCR) || (s_axi_awsize != SIZE_WORD) ||
            (s_axi_awaddr[WORD_LSB-1:0] != {WORD_LSB{1'b0}});
        resp_err_reg <= 1'b0;
      end

      if (w_fire) begin
        beat_addr_reg  <= beat_addr_reg + WORD_BYTES;
        beats_left_reg <= beats_left_reg - 1'b1;
        if (beat_drop) begin
          resp_err_reg <= 1'b1;
        end
        if (beats_left_reg == 8'd0) begin
          bvalid_reg <= 1'b1;
        end
      end

      if (b_fire) begin
        bvalid_reg <= 1'b0;
        burst_active_reg <= 1'b0;
      end
    end
  end

  // Merge beat into staging entry
  integer merge_slot;
  integer merge_word;
  always @* begin
    stage_data_next = stage_data_reg;
    case (beat_table)
      BOL_TABLE_GEN: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_WEIGHT_W] = s_axi_wdata[0+:BOL_WEIGHT_W];
          stage_data_next[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] = s_axi_wdata[8+:BOL_ADJ_COUNT_W];
        end
        for (merge_word = 1; merge_word <= 2; merge_word = merge_word + 1) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*(4*(merge_word-1)+merge_slot)+:BOL_QUBIT_W] =
                  s_axi_wdata[16*merge_slot+:BOL_QUBIT_W];
            end
          end
        end
        for (merge_word = 3; merge_word <= BOL_TBL_GEN_LAST_WORD; merge_word = merge_word + 1) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 2; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*(2*(merge_word-3)+merge_slot)+:BOL_ADJ_SLOT_W] = {
                s_axi_wdata[32*merge_slot+16+:BOL_MASK_W], s_axi_wdata[32*merge_slot+:BOL_CHECK_W]
              };
            end
          end
        end
      end
      BOL_TABLE_CHECK: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_CHECK_GENS_W] = s_axi_wdata[0+:BOL_CHECK_GENS_W];
        end
        for (
            merge_word = 1; merge_word <= BOL_TBL_CHECK_LAST_WORD; merge_word = merge_word + 1
        ) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_C2G_GEN_LSB+BOL_GEN_W*(4*(merge_word-1)+merge_slot)+:BOL_GEN_W] =
                  s_axi_wdata[16*merge_slot+:BOL_GEN_W];
            end
          end
        end
      end
      BOL_TABLE_QUBIT: begin
        if (beat_first) begin
          stage_data_next[0+:BOL_QUBIT_CHECKS_W] = s_axi_wdata[0+:BOL_QUBIT_CHECKS_W];
        end
        for (
            merge_word = 1; merge_word <= BOL_TBL_QUBIT_LAST_WORD; merge_word = merge_word + 1
        ) begin
          if (beat_word == merge_word[WORD_W-1:0]) begin
            for (merge_slot = 0; merge_slot < 4; merge_slot = merge_slot + 1) begin
              stage_data_next[BOL_Q2C_CHECK_LSB+BOL_CHECK_W*(4*(merge_word-1)+merge_slot)+:BOL_CHECK_W] =
                  s_axi_wdata[16*merge_slot+:BOL_CHECK_W];
            end
          end
        end
      end
      default: begin
        stage_data_next = {{(BOL_ENTRY_W - BOL_BP_WORD_W) {1'b0}}, s_axi_wdata};
      end
    endcase
  end

  // Assemble entry
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      stage_valid_reg <= 1'b0;
      stage_lane_reg  <= 1'b0;
      stage_table_reg <= BOL_TABLE_GEN;
      stage_index_reg <= {INDEX_W{1'b0}};
      stage_word_reg  <= {WORD_W{1'b0}};
    end else if (beat_take) begin
      if (beat_order_bad || beat_complete) begin
        stage_valid_reg <= 1'b0;
      end else begin
        stage_valid_reg <= 1'b1;
        stage_lane_reg  <= beat_lane;
        stage_table_reg <= beat_table;
        stage_index_reg <= beat_index;
        stage_word_reg  <= beat_word + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      stage_data_reg <= stage_data_next;
    end
  end

  // Hand completed entry to checks
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      p1_valid_reg <= 1'b0;
      p1_order_reg <= 1'b0;
      p1_lane_reg  <= 1'b0;
      p1_table_reg <= BOL_TABLE_GEN;
      p1_sub_reg   <= BOL_SUB_PLACEMENT;
      p1_index_reg <= {INDEX_W{1'b0}};
    end else begin
      p1_valid_reg <= beat_complete || beat_order_bad;
      p1_order_reg <= beat_order_bad;
      p1_lane_reg  <= beat_lane;
      p1_table_reg <= beat_table;
      p1_sub_reg   <= beat_sub;
      p1_index_reg <= beat_index;
    end
  end

  always @(posedge clk) begin
    if (beat_complete) begin
      p1_data_reg <= stage_data_next;
    end
  end

  // Pick lane geometry
  wire [BOL_NQ_W-1:0] lane_gens = {1'b0, p1_lane_reg ? z_gens : x_gens};
  wire [BOL_NQ_W-1:0] lane_checks = {1'b0, p1_lane_reg ? x_gens : z_gens};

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
      .sub(p1_sub_reg),
      .index(p1_index_reg),
      .word(p1_data_reg[0+:BOL_BP_WORD_W]),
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
  wire [BOL_WEIGHT_W-1:0] gen_weight = p1_data_reg[0+:BOL_WEIGHT_W];
  wire [BOL_ADJ_COUNT_W-1:0] gen_count = p1_data_reg[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W];
  wire [BOL_CHECK_GENS_W-1:0] c2g_count = p1_data_reg[0+:BOL_CHECK_GENS_W];
  wire [BOL_QUBIT_CHECKS_W-1:0] q2c_count = p1_data_reg[0+:BOL_QUBIT_CHECKS_W];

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
      qubit_high[cmp_slot] = {1'b0, p1_data_reg[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*cmp_slot+:BOL_QUBIT_W]} >=
          num_qubits;
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_ADJ; cmp_slot = cmp_slot + 1) begin
      adj_live[cmp_slot] = cmp_slot < gen_count;
      adj_check_high[cmp_slot] = {2'b00, p1_data_reg[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+:BOL_CHECK_W]}
          >= lane_checks;
      mask = p1_data_reg[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+BOL_CHECK_W+:BOL_MASK_W];
      adj_mask_bad[cmp_slot] = (mask == {BOL_MASK_W{1'b0}}) || ((mask & ~weight_live) != 0);
    end

    adj_check_order[0] = 1'b0;
    for (cmp_slot = 1; cmp_slot < BOL_MAX_ADJ; cmp_slot = cmp_slot + 1) begin
      adj_check_order[cmp_slot] = p1_data_reg[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*cmp_slot+:BOL_CHECK_W] <=
          p1_data_reg[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*(cmp_slot-1)+:BOL_CHECK_W];
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_CHECK_GENS; cmp_slot = cmp_slot + 1) begin
      c2g_live[cmp_slot] = cmp_slot < c2g_count;
      c2g_gen_high[cmp_slot] = {2'b00, p1_data_reg[BOL_C2G_GEN_LSB+BOL_GEN_W*cmp_slot+:BOL_GEN_W]} >=
          lane_gens;
    end

    for (cmp_slot = 0; cmp_slot < BOL_MAX_QUBIT_CHECKS; cmp_slot = cmp_slot + 1) begin
      q2c_live[cmp_slot] = cmp_slot < q2c_count;
      q2c_check_high[cmp_slot] = {2'b00, p1_data_reg[BOL_Q2C_CHECK_LSB+BOL_CHECK_W*cmp_slot+:BOL_CHECK_W]}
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
            p1_data_reg[BOL_ADJ_SLOT_LSB+BOL_ADJ_SLOT_W*degree_adj+BOL_CHECK_W+degree_slot];
      end
      degree[DEGREE_W*degree_slot+:DEGREE_W] = count_ones(degree_column);
    end
  end

  // Keep slots below weight and count
  integer keep_slot;
  always @* begin
    keep = {BOL_ENTRY_W{1'b0}};
    case (p1_table_reg)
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
  wire is_gen = p1_table_reg == BOL_TABLE_GEN;
  wire is_check = p1_table_reg == BOL_TABLE_CHECK;
  wire is_qubit = p1_table_reg == BOL_TABLE_QUBIT;
  wire is_ext = p1_table_reg == BOL_TABLE_EXTENDED;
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
    flags[BOL_VIOL_ENTRY_RANGE] = (!is_ext && (p1_index_reg >= {1'b0, entry_limit})) ||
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
      p2_valid_reg <= p1_valid_reg;
      p2_order_reg <= p1_order_reg;
      p2_lane_reg <= p1_lane_reg;
      p2_table_reg <= p1_table_reg;
      p2_sub_reg <= p1_sub_reg;
      p2_index_reg <= p1_index_reg;
      p2_flags_reg <= flags;
      p2_adj_order_reg <= is_gen && |(adj_check_order & adj_live);
      p2_row_reg <= is_ext && ext_row_high;
      p2_logical_reg <= is_ext && ext_logical_high;
      p2_degree_reg <= is_gen ? degree : {BOL_MAX_WEIGHT * DEGREE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_data_reg <= p1_data_reg & keep;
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
  wire p2_ext = p2_table_reg == BOL_TABLE_EXTENDED;
  wire [3:0] p2_detail = (kind == BOL_VIOL_SCHEDULE) ? BOL_SCHED_ROW : 4'd0;
  wire [1:0] p2_sub = p2_ext ? p2_sub_reg : 2'b00;

  // Drive table write bus
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      wr_valid_reg <= 2'b00;
      wr_table_reg <= BOL_TABLE_GEN;
      wr_index_reg <= {BOL_QUBIT_W{1'b0}};
    end else begin
      wr_valid_reg <= {p2_write && !p2_ext && p2_lane_reg, p2_write && !p2_ext && !p2_lane_reg};
      wr_table_reg <= p2_table_reg;
      wr_index_reg <= p2_index_reg[BOL_QUBIT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      wr_data_reg <= p2_data_reg;
    end
  end

  assign tbl_wr_valid = wr_valid_reg;
  assign tbl_wr_table = wr_table_reg;
  assign tbl_wr_index = wr_index_reg;
  assign tbl_wr_data  = wr_data_reg;

  // Drive extended table write bus
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      ext_valid_reg <= 1'b0;
      ext_lane_reg  <= 1'b0;
      ext_sub_reg   <= BOL_SUB_PLACEMENT;
      ext_index_reg <= {INDEX_W{1'b0}};
    end else begin
      ext_valid_reg <= p2_write && p2_ext;
      ext_lane_reg  <= p2_lane_reg;
      ext_sub_reg   <= p2_sub_reg;
      ext_index_reg <= p2_index_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      ext_data_reg <= p2_data_reg[0+:BOL_BP_WORD_W];
    end
  end

  assign ext_wr_valid = ext_valid_reg;
  assign ext_wr_lane  = ext_lane_reg;
  assign ext_wr_sub   = ext_sub_reg;
  assign ext_wr_index = ext_index_reg;
  assign ext_wr_data  = ext_data_reg;

  // Pick first lane violation of the commit check
  wire chk_pick_z = !chk_found_reg[0];
  wire [3:0] chk_kind = chk_pick_z ? chk_kind_reg[4+:4] : chk_kind_reg[0+:4];
  wire [3:0] chk_detail = chk_pick_z ? chk_detail_reg[4+:4] : chk_detail_reg[0+:4];
  wire [1:0] chk_sub = (chk_kind == BOL_VIOL_SCHEDULE) ? BOL_SUB_SCHEDULE : BOL_SUB_PLACEMENT;
  wire [BOL_VREG_ENTRY_W-1:0] chk_entry = chk_pick_z ? chk_entry_reg[BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W] :
      chk_entry_reg[0+:BOL_VREG_ENTRY_W];
  wire chk_record = (commit_state_reg == COMMIT_RECORD) && (|chk_found_reg);

  // Record first violation
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      violation_reg <= 32'd0;
    end else if (p2_violation && !violation_reg[31]) begin
      violation_reg <= {
        1'b1,
        p2_lane_reg,
        p2_table_reg,
        kind,
        p2_detail,
        p2_sub,
        {VIOL_GAP_W{1'b0}},
        {(BOL_VREG_ENTRY_W - INDEX_W) {1'b0}},
        p2_index_reg
      };
    end else if (chk_record && !violation_reg[31]) begin
      violation_reg <= {
        1'b1,
        chk_pick_z,
        BOL_TABLE_EXTENDED,
        chk_kind,
        chk_detail,
        chk_sub,
        {VIOL_GAP_W{1'b0}},
        chk_entry
      };
    end
  end

  assign violation_valid = violation_reg[31];
  assign violation = violation_reg;

  // Mark written entries
  wire [SLOT_W-1:0] p2_index_wide = p2_index_reg;
  // Indices on the write path are below the build maximum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] gen_slot_wide = p2_lane_reg ? GEN_LANE_BASE + p2_index_wide : p2_index_wide;
  wire [SLOT_W-1:0] qubit_slot_wide = p2_lane_reg ? QUBIT_LANE_BASE + p2_index_wide : p2_index_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GEN_SLOT_W-1:0] gen_slot = gen_slot_wide[GEN_SLOT_W-1:0];
  wire [QUBIT_SLOT_W-1:0] qubit_slot = qubit_slot_wide[QUBIT_SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      gen_written_reg   <= {2 * MAX_GENS{1'b0}};
      check_written_reg <= {2 * MAX_GENS{1'b0}};
      qubit_written_reg <= {2 * MAX_QUBITS{1'b0}};
    end else if (p2_write) begin
      case (p2_table_reg)
        BOL_TABLE_GEN:   gen_written_reg[gen_slot] <= 1'b1;
        BOL_TABLE_CHECK: check_written_reg[gen_slot] <= 1'b1;
        BOL_TABLE_QUBIT: qubit_written_reg[qubit_slot] <= 1'b1;
        default: begin
        end
      endcase
    end
  end

  // Note tables touched
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      touched_reg <= 1'b0;
    end else if (w_fire && load_mode) begin
      touched_reg <= 1'b1;
    end
  end

  assign tables_touched = touched_reg;

  // Pad written bits to whole chunks
  reg [SCAN_BITS-1:0] x_gen_scan;
  reg [SCAN_BITS-1:0] z_gen_scan;
  reg [SCAN_BITS-1:0] x_check_scan;
  reg [SCAN_BITS-1:0] z_check_scan;
  reg [SCAN_BITS-1:0] x_qubit_scan;
  reg [SCAN_BITS-1:0] z_qubit_scan;

  always @* begin
    x_gen_scan = {SCAN_BITS{1'b1}};
    z_gen_scan = {SCAN_BITS{1'b1}};
    x_check_scan = {SCAN_BITS{1'b1}};
    z_check_scan = {SCAN_BITS{1'b1}};
    x_qubit_scan = {SCAN_BITS{1'b1}};
    z_qubit_scan = {SCAN_BITS{1'b1}};
    x_gen_scan[0+:MAX_GENS] = gen_written_reg[0+:MAX_GENS];
    z_gen_scan[0+:MAX_GENS] = gen_written_reg[MAX_GENS+:MAX_GENS];
    x_check_scan[0+:MAX_GENS] = check_written_reg[0+:MAX_GENS];
    z_check_scan[0+:MAX_GENS] = check_written_reg[MAX_GENS+:MAX_GENS];
    x_qubit_scan[0+:MAX_QUBITS] = qubit_written_reg[0+:MAX_QUBITS];
    z_qubit_scan[0+:MAX_QUBITS] = qubit_written_reg[MAX_QUBITS+:MAX_QUBITS];
  end

  // Entries of a chunk below a geometry limit
  function [SCAN_W-1:0] below_limit;
    input [BOL_NQ_W-1:0] limit;
    input [CHUNK_W-1:0] chunk;
    reg [LIMIT_HI_W-1:0] chunk_wide;
    integer bit_index;
    begin
      chunk_wide = {{(LIMIT_HI_W - CHUNK_W) {1'b0}}, chunk};
      for (bit_index = 0; bit_index < SCAN_W; bit_index = bit_index + 1) begin
        below_limit[bit_index] = (chunk_wide < limit[BOL_NQ_W-1:SCAN_LOG2]) ||
            ((chunk_wide == limit[BOL_NQ_W-1:SCAN_LOG2]) && (bit_index < limit[SCAN_LOG2-1:0]));
      end
    end
  endfunction

  // Find unwritten entries in chunk
  wire [BOL_NQ_W-1:0] x_gens_wide = {1'b0, x_gens};
  wire [BOL_NQ_W-1:0] z_gens_wide = {1'b0, z_gens};
  wire [SCAN_W-1:0] chunk_unwritten = (~x_gen_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      x_gens_wide, scan_chunk_reg
  )) | (~z_gen_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      z_gens_wide, scan_chunk_reg
  )) | (~x_check_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      z_gens_wide, scan_chunk_reg
  )) | (~z_check_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      x_gens_wide, scan_chunk_reg
  )) | (~x_qubit_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      num_qubits, scan_chunk_reg
  )) | (~z_qubit_scan[SCAN_W*scan_chunk_reg+:SCAN_W] & below_limit(
      num_qubits, scan_chunk_reg
  ));

  // Evaluate commit
  // The write port stays closed one cycle past commit_done so that load mode
  // has ended before the next beat can be accepted.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_state_reg <= COMMIT_IDLE;
      scan_chunk_reg <= {CHUNK_W{1'b0}};
      unwritten_reg <= 1'b0;
      commit_done_reg <= 1'b0;
      commit_violation_reg <= 1'b0;
      commit_unwritten_reg <= 1'b0;
      chk_start_reg <= 2'b00;
    end else begin
      commit_done_reg <= 1'b0;
      chk_start_reg   <= 2'b00;
      case (commit_state_reg)
        COMMIT_IDLE: begin
          if (commit_request) begin
            commit_state_reg <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          scan_chunk_reg <= {CHUNK_W{1'b0}};
          unwritten_reg  <= 1'b0;
          if (!p1_valid_reg && !p2_valid_reg) begin
            commit_state_reg <= COMMIT_SCAN;
          end
        end
        COMMIT_SCAN: begin
          unwritten_reg  <= unwritten_reg || (|chunk_unwritten);
          scan_chunk_reg <= scan_chunk_reg + 1'b1;
          if (scan_chunk_reg == CHUNK_LAST) begin
            commit_state_reg <= (HAS_BP != 0) ? COMMIT_CHECK : COMMIT_REPORT;
            chk_start_reg <= {2{HAS_BP != 0}};
          end
        end
        COMMIT_CHECK: begin
          if (!(|chk_start_reg) && (&(chk_seen_reg | chk_done))) begin
            commit_state_reg <= COMMIT_RECORD;
          end
        end
        COMMIT_RECORD: begin
          commit_state_reg <= COMMIT_REPORT;
        end
        COMMIT_REPORT: begin
          commit_done_reg <= 1'b1;
          commit_violation_reg <= violation_reg[31];
          commit_unwritten_reg <= unwritten_reg;
          commit_state_reg <= COMMIT_DONE;
        end
        COMMIT_DONE: begin
          commit_state_reg <= COMMIT_SETTLE;
        end
        default: begin
          commit_state_reg <= COMMIT_IDLE;
        end
      endcase
    end
  end

  // Collect lane check results
  always @(posedge clk) begin
    if (!rst_n || (|chk_start_reg)) begin
      chk_seen_reg  <= 2'b00;
      chk_found_reg <= 2'b00;
    end else begin
      chk_seen_reg  <= chk_seen_reg | chk_done;
      chk_found_reg <= chk_found_reg | (chk_done & chk_violation_valid);
    end
  end

  integer chk_lane;
  always @(posedge clk) begin
    for (chk_lane = 0; chk_lane < 2; chk_lane = chk_lane + 1) begin
      if (chk_done[chk_lane]) begin
        chk_kind_reg[4*chk_lane+:4] <= chk_violation_kind[4*chk_lane+:4];
        chk_detail_reg[4*chk_lane+:4] <= chk_violation_detail[4*chk_lane+:4];
        chk_entry_reg[BOL_VREG_ENTRY_W*chk_lane+:BOL_VREG_ENTRY_W] <=
            chk_violation_entry[BOL_VREG_ENTRY_W*chk_lane+:BOL_VREG_ENTRY_W];
      end
    end
  end

  assign chk_start = chk_start_reg;
  assign commit_done = commit_done_reg;
  assign commit_violation = commit_violation_reg;
  assign commit_unwritten = commit_unwritten_reg;

endmodule
