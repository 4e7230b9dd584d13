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

  // Schedule write groups
  // Each group of eight schedule RAMs takes its write from registers of its
  // own, so that no flop drives the pins of all 32.
  localparam integer GROUP_SEL_W = 2;
  localparam integer SCHED_GROUPS = 1 << GROUP_SEL_W;
  localparam integer GROUP_PROC_W = BOL_BP_PROC_W - GROUP_SEL_W;
  localparam integer GROUP_PROCS = 1 << GROUP_PROC_W;

  // Clear row counter
  reg clear_busy_reg;
  reg clear_tail_reg;
  reg [CLEAR_W-1:0] clear_row_reg;

  // The clear writes through the write stages, so its last row lands a
  // cycle after the counter stops and clear_busy covers that cycle too.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_reg <= 1'b0;
      clear_tail_reg <= 1'b0;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else begin
      clear_tail_reg <= clear_busy_reg;
      if (clear) begin
        clear_busy_reg <= 1'b1;
        clear_row_reg  <= {CLEAR_W{1'b0}};
      end else if (clear_busy_reg) begin
        if (clear_row_reg == CLEAR_LAST) begin
          clear_busy_reg <= 1'b0;
        end
        clear_row_reg <= clear_row_reg + 1'b1;
      end
    end
  end

  assign clear_busy = clear_busy_reg || clear_tail_reg;

  // Register the write bus
  // The schedule groups and the placement register the write again, and it
  // lands two cycles after it arrives. A clear drops a write still in
  // flight, which it would zero anyway.
  reg in_valid_reg;
  reg [1:0] in_sub_reg;
  reg [BOL_TBL_EXT_INDEX_W-1:0] in_index_reg;
  reg [WORD_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      in_sub_reg   <= wr_sub;
      in_index_reg <= wr_index;
      in_data_reg  <= wr_data;
    end
  end

  // Decode table writes
  // The loader answers an entry past the table with an error, so only the
  // low index bits that the build needs address the placement.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_TBL_EXT_INDEX_W-1:0] wr_index_all = in_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BOL_BP_PROC_W-1:0] wr_proc = wr_index_all[BEAT_W+:BOL_BP_PROC_W];
  wire [BEAT_W-1:0] wr_beat = wr_index_all[BEAT_W-1:0];
  wire [SLOT_W-1:0] wr_slot = wr_index_all[SLOT_W-1:0];
  wire sched_write = in_valid_reg && in_sub_reg == BOL_SUB_SCHEDULE;
  wire place_write = in_valid_reg && in_sub_reg == BOL_SUB_PLACEMENT;

  // Schedule RAMs, one per processor, all read at one beat
  wire clear_sched = clear_busy_reg && ({1'b0, clear_row_reg} < SCHED_ROWS);
  wire [BEAT_W-1:0] clear_beat = clear_row_reg[BEAT_W-1:0];
  wire [PROCS-1:0] sched_write_bits;
  wire [SCHED_GROUPS*BEAT_W-1:0] sched_beats;
  wire [SCHED_GROUPS*WORD_W-1:0] sched_words;

  genvar group;
  generate
    for (group = 0; group < SCHED_GROUPS; group = group + 1) begin : g_sched_group
      localparam [GROUP_SEL_W-1:0] GROUP_ID = group;
      reg [GROUP_PROCS-1:0] write_reg;
      reg [BEAT_W-1:0] beat_reg;
      reg [WORD_W-1:0] word_reg;
      wire group_hit = sched_write && wr_proc[GROUP_PROC_W+:GROUP_SEL_W] == GROUP_ID;
      wire [GROUP_PROCS-1:0] select = {
        {(GROUP_PROCS - 1) {1'b0}}, group_hit
      } << wr_proc[GROUP_PROC_W-1:0];

      // Stage schedule write
      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg <= {GROUP_PROCS{1'b0}};
        end else begin
          write_reg <= clear_busy_reg ? {GROUP_PROCS{clear_sched}} : select;
        end
      end

      always @(posedge clk) begin
        if (clear_busy_reg) begin
          beat_reg <= clear_beat;
          word_reg <= {WORD_W{1'b0}};
        end else if (group_hit) begin
          beat_reg <= wr_beat;
          word_reg <= in_data_reg & SCHED_MASK;
        end
      end

      assign sched_write_bits[group*GROUP_PROCS+:GROUP_PROCS] = write_reg;
      assign sched_beats[group*BEAT_W+:BEAT_W] = beat_reg;
      assign sched_words[group*WORD_W+:WORD_W] = word_reg;
    end
  endgenerate

  genvar proc;
  generate
    for (proc = 0; proc < PROCS; proc = proc + 1) begin : g_sched
      localparam integer GROUP = proc / GROUP_PROCS;
      wire write = sched_write_bits[proc];
      wire en = write || sched_rd_en;
      wire [BEAT_W-1:0] addr = write ? sched_beats[GROUP*BEAT_W+:BEAT_W] : sched_rd_beat;

      bol_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BEATS)
      ) u_sched (
          .clk  (clk),
          .en   (en),
          .we   (write),
          .addr (addr),
          .wdata(sched_words[GROUP*WORD_W+:WORD_W]),
          .rdata(sched_rd_data[proc*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Placement RAM, one entry per slot
  reg place_write_reg;
  reg [SLOT_W-1:0] place_slot_reg;
  reg [PLACE_W-1:0] place_word_reg;
  wire clear_place = clear_busy_reg && ({1'b0, clear_row_reg} < PLACE_ROWS);

  // Stage placement write
  always @(posedge clk) begin
    if (!rst_n) begin
      place_write_reg <= 1'b0;
    end else begin
      place_write_reg <= clear_busy_reg ? clear_place : place_write;
    end
  end

  always @(posedge clk) begin
    if (clear_busy_reg) begin
      place_slot_reg <= clear_row_reg[SLOT_W-1:0];
      place_word_reg <= {PLACE_W{1'b0}};
    end else if (place_write) begin
      place_slot_reg <= wr_slot;
      place_word_reg <= in_data_reg[PLACE_W-1:0] & PLACE_MASK;
    end
  end

  wire place_en = place_write_reg || place_rd_en;
  wire [SLOT_W-1:0] place_addr = place_write_reg ? place_slot_reg : place_rd_slot;

  bol_ram_sp #(
      .WIDTH(PLACE_W),
      .DEPTH(MAX_QUBITS)
  ) u_place (
      .clk  (clk),
      .en   (place_en),
      .we   (place_write_reg),
      .addr (place_addr),
      .wdata(place_word_reg),
      .rdata(place_rd_data)
  );

endmodule
