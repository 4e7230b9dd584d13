// BP schedule and placement tables

module bol_bp_tables (
    clk,
    rst_n,
    wr_valid,
    wr_sub,
    wr_index,
    wr_data,
    clear,
    clear_busy,
    sched_rd_en,
    sched_rd_beat,
    sched_rd_data,
    place_rd_en,
    place_rd_slot,
    place_rd_data
);

  parameter integer MAX_QUBITS = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROCS = BOL_BP_PROCS;
  localparam integer WORD_W = BOL_BP_WORD_W;
  localparam integer BEAT_W = BOL_BP_BEAT_W;
  localparam integer BEATS = BOL_BP_MAX_BEATS;
  localparam integer PLACE_W = BOL_BP_PLACE_W;
  localparam integer SLOT_W = (MAX_QUBITS > 1) ? $clog2(MAX_QUBITS) : 1;
  localparam integer CLEAR_ROWS = (MAX_QUBITS > BEATS) ? MAX_QUBITS : BEATS;
  localparam integer CLEAR_W = $clog2(CLEAR_ROWS);
  localparam integer CLEAR_LAST_ROW = CLEAR_ROWS - 1;
  localparam [CLEAR_W-1:0] CLEAR_LAST = CLEAR_LAST_ROW[CLEAR_W-1:0];
  localparam [CLEAR_W:0] SCHED_ROWS = BEATS[CLEAR_W:0];
  localparam [CLEAR_W:0] PLACE_ROWS = MAX_QUBITS[CLEAR_W:0];

  // Stored schedule bits: each port's valid, row and offset, the check index
  // and the first and last flags. The rest is stored as zero.
  localparam [WORD_W-1:0] PORT_FIELD_MASK = 64'h0000_0000_0000_09FF;
  localparam [WORD_W-1:0] SCHED_MASK = 64'h3000_0000_0000_0000 |
      (64'h3FF << BOL_BP_CHECK_LSB) | PORT_FIELD_MASK | (PORT_FIELD_MASK << 12) |
      (PORT_FIELD_MASK << 24) | (PORT_FIELD_MASK << 36);
  localparam [PLACE_W-1:0] PLACE_MASK = 16'h87FF;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [1:0] wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] wr_index;
  input wire [WORD_W-1:0] wr_data;
  input wire clear;
  output wire clear_busy;
  input wire sched_rd_en;
  input wire [BEAT_W-1:0] sched_rd_beat;
  output wire [PROCS*WORD_W-1:0] sched_rd_data;
  input wire place_rd_en;
  input wire [SLOT_W-1:0] place_rd_slot;
  output wire [PLACE_W-1:0] place_rd_data;

  // Clear row counter
  reg clear_busy_reg;
  reg [CLEAR_W-1:0] clear_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_reg <= 1'b0;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else if (clear) begin
      clear_busy_reg <= 1'b1;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else if (clear_busy_reg) begin
      if (clear_row_reg == CLEAR_LAST) begin
        clear_busy_reg <= 1'b0;
      end
      clear_row_reg <= clear_row_reg + 1'b1;
    end
  end

  assign clear_busy = clear_busy_reg;

  // Decode table writes
  // The loader answers an entry past the table with an error, so only the
  // low index bits that the build needs address the placement.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_TBL_EXT_INDEX_W-1:0] wr_index_all = wr_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BOL_BP_PROC_W-1:0] wr_proc = wr_index_all[BEAT_W+:BOL_BP_PROC_W];
  wire [BEAT_W-1:0] wr_beat = wr_index_all[BEAT_W-1:0];
  wire [SLOT_W-1:0] wr_slot = wr_index_all[SLOT_W-1:0];
  wire sched_write = wr_valid && wr_sub == BOL_SUB_SCHEDULE;
  wire place_write = wr_valid && wr_sub == BOL_SUB_PLACEMENT;

  // Schedule RAMs, one per processor, all read at one beat
  wire clear_sched = clear_busy_reg && ({1'b0, clear_row_reg} < SCHED_ROWS);
  wire [BEAT_W-1:0] clear_beat = clear_row_reg[BEAT_W-1:0];

  genvar proc;
  generate
    for (proc = 0; proc < PROCS; proc = proc + 1) begin : g_sched
      wire write_hit = sched_write && wr_proc == proc;
      wire en = clear_busy_reg ? clear_sched : (write_hit || sched_rd_en);
      wire we = clear_busy_reg || write_hit;
      wire [BEAT_W-1:0] addr = clear_busy_reg ? clear_beat : write_hit ? wr_beat : sched_rd_beat;
      wire [WORD_W-1:0] wdata = clear_busy_reg ? {WORD_W{1'b0}} : (wr_data & SCHED_MASK);

      bol_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BEATS)
      ) u_sched (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(sched_rd_data[proc*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Placement RAM, one entry per slot
  wire clear_place = clear_busy_reg && ({1'b0, clear_row_reg} < PLACE_ROWS);
  wire place_en = clear_busy_reg ? clear_place : (place_write || place_rd_en);
  wire place_we = clear_busy_reg || place_write;
  wire [SLOT_W-1:0] place_addr = clear_busy_reg ? clear_row_reg[SLOT_W-1:0] :
      place_write ? wr_slot : place_rd_slot;
  wire [PLACE_W-1:0] place_wdata = clear_busy_reg ? {PLACE_W{1'b0}} :
      (wr_data[PLACE_W-1:0] & PLACE_MASK);

  bol_ram_sp #(
      .WIDTH(PLACE_W),
      .DEPTH(MAX_QUBITS)
  ) u_place (
      .clk  (clk),
      .en   (place_en),
      .we   (place_we),
      .addr (place_addr),
      .wdata(place_wdata),
      .rdata(place_rd_data)
  );

endmodule
