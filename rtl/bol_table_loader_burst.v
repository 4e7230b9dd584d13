// Table loader write channel

module bol_table_loader_burst (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    load_mode,
    clear_start,
    clear_busy,
    commit_idle,
    tables_touched,
    beat_take,
    beat_lane,
    beat_table,
    beat_sub,
    beat_index,
    beat_word,
    beat_last_word
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer AXI_ID_W = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;
  localparam integer WORD_W = BOL_TBL_GEN_WORDS_LOG2;

  input wire clk;
  input wire rst_n;
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input wire [8-1:0] s_axi_awlen;
  input wire [3-1:0] s_axi_awsize;
  input wire [2-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [8-1:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire load_mode;
  input wire clear_start;
  input wire clear_busy;
  input wire commit_idle;
  output wire tables_touched;
  output wire beat_take;
  output wire beat_lane;
  output wire [2-1:0] beat_table;
  output wire [2-1:0] beat_sub;
  output wire [INDEX_W-1:0] beat_index;
  output reg [WORD_W-1:0] beat_word;
  output reg [WORD_W-1:0] beat_last_word;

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
  localparam [BOL_TBL_ADDR_W-1:0] WORD_BYTES = 8;
  localparam [WIDE_INDEX_W-1:0] GEN_ENTRIES = MAX_GENS[WIDE_INDEX_W-1:0];
  localparam [WIDE_INDEX_W-1:0] QUBIT_ENTRIES = MAX_QUBITS[WIDE_INDEX_W-1:0];
  localparam [WORD_W-1:0] GEN_LAST = BOL_TBL_GEN_LAST_WORD[WORD_W-1:0];
  localparam [WORD_W-1:0] CHECK_LAST = BOL_TBL_CHECK_LAST_WORD[WORD_W-1:0];
  localparam [WORD_W-1:0] QUBIT_LAST = BOL_TBL_QUBIT_LAST_WORD[WORD_W-1:0];
  localparam [INDEX_W-1:0] PLACE_ENTRIES = MAX_QUBITS[INDEX_W-1:0];
  localparam integer MASK_WORDS = MAX_LOGICALS / BOL_LOGICAL_WORD_W;
  localparam integer MASK_WORD_W = BOL_LOGICAL_WORD_SEL_W + 1;
  localparam [MASK_WORD_W-1:0] MASK_WORD_LIMIT = MASK_WORDS[MASK_WORD_W-1:0];
  localparam [BOL_NQ_W-1:0] MASK_QUBIT_LIMIT = MAX_QUBITS[BOL_NQ_W-1:0];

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

  // Handshakes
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
  reg [WIDE_INDEX_W-1:0] beat_wide_index;
  reg beat_beyond;
  reg ext_beyond;

  assign beat_lane  = beat_addr_reg[BOL_TBL_LANE_BIT];
  assign beat_table = beat_addr_reg[BOL_TBL_TABLE_LSB+:2];
  assign beat_sub   = beat_addr_reg[BOL_TBL_SUB_LSB+:2];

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

  assign beat_index = beat_wide_index;

  // Classify beat
  wire beat_drop = !load_mode || burst_bad_reg || (s_axi_wstrb != STRB_FULL) || beat_beyond ||
      (beat_word > beat_last_word);

  assign beat_take = w_fire && !beat_drop && !clear_start;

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

  // Note tables touched
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      touched_reg <= 1'b0;
    end else if (w_fire && load_mode) begin
      touched_reg <= 1'b1;
    end
  end

  assign tables_touched = touched_reg;

endmodule
