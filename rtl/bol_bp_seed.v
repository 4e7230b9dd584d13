// BP seed of the frame

module bol_bp_seed (
    clk,
    rst_n,
    start,
    sign_row,
    sign_bits,
    place_rd_en,
    place_rd_slot,
    place_rd_data,
    q2c_rd_en,
    q2c_rd_index,
    q2c_rd_data,
    expired,
    cor_room,
    tog_valid,
    tog_qubit,
    tog_checks,
    tog_check_mask,
    cor_push,
    cor_beat,
    busy,
    done,
    cut,
    seeded
);

  parameter integer MAX_QUBITS = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = BOL_BP_BANKS;
  localparam integer BANK_W = BOL_BP_BANK_W;
  localparam integer ROWS = MAX_QUBITS / BANKS;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer SLOT_W = (MAX_QUBITS > 1) ? $clog2(MAX_QUBITS) : 1;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_ADDR_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_ADDR_W-1:0];
  localparam integer SLOTS_PER_BEAT = BOL_AXIS_W / BOL_SLOT_W;
  localparam integer BEAT_SLOT_W = $clog2(SLOTS_PER_BEAT);
  localparam integer SLOT_PAD_W = BOL_SLOT_VALID_BIT - BOL_QUBIT_W;
  localparam integer CHECKS_W = BOL_MAX_QUBIT_CHECKS * BOL_CHECK_W;
  localparam integer ROOM_EXTRA_W = BOL_COR_ROOM_W + 1;
  localparam integer LAST_PACK_INDEX = SLOTS_PER_BEAT - 1;
  localparam [BEAT_SLOT_W-1:0] LAST_PACK_SLOT = LAST_PACK_INDEX[BEAT_SLOT_W-1:0];

  // A qubit that opens a beat needs room for that beat and the status beat
  localparam [ROOM_EXTRA_W-1:0] ROOM_NEEDED = 2;

  input wire clk;
  input wire rst_n;
  input wire start;
  output wire [ROW_ADDR_W-1:0] sign_row;
  input wire [BANKS-1:0] sign_bits;
  output wire place_rd_en;
  output wire [SLOT_W-1:0] place_rd_slot;
  input wire [BOL_BP_PLACE_W-1:0] place_rd_data;
  output wire q2c_rd_en;
  output wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  input wire [BOL_Q2C_W-1:0] q2c_rd_data;
  input wire expired;
  input wire [BOL_COR_ROOM_W-1:0] cor_room;
  output wire tog_valid;
  output wire [BOL_QUBIT_W-1:0] tog_qubit;
  output wire [CHECKS_W-1:0] tog_checks;
  output wire [BOL_MAX_QUBIT_CHECKS-1:0] tog_check_mask;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire busy;
  output wire done;
  output wire cut;
  output wire [BOL_BP_SEEDED_W-1:0] seeded;

  // Lowest set bit of a sign row, as a tree of pairs
  function [BANK_W-1:0] lowest_bank;
    input [BANKS-1:0] bits;
    reg [BANKS-1:0] valid;
    reg [BANKS*BANK_W-1:0] index;
    integer level;
    integer node;
    begin
      valid = bits;
      index = {(BANKS * BANK_W) {1'b0}};
      for (level = 0; level < BANK_W; level = level + 1) begin
        for (node = 0; node < (BANKS >> (level + 1)); node = node + 1) begin
          if (valid[2*node]) begin
            index[node*BANK_W+:BANK_W] = index[2*node*BANK_W+:BANK_W];
          end else begin
            index[node*BANK_W+:BANK_W] = index[(2*node+1)*BANK_W+:BANK_W] | (1 << level);
          end
          valid[node] = valid[2*node] | valid[2*node+1];
        end
      end
      lowest_bank = index[BANK_W-1:0];
    end
  endfunction

  // Scan state
  reg active_reg;
  reg scanning_reg;
  reg loading_reg;
  reg [ROW_ADDR_W-1:0] row_reg;
  reg [BANKS-1:0] remaining_reg;
  reg lookup_valid_reg;
  reg fetch_valid_reg;
  reg [BOL_QUBIT_W-1:0] fetch_qubit_reg;
  reg tog_valid_reg;
  reg [BOL_QUBIT_W-1:0] tog_qubit_reg;
  reg [CHECKS_W-1:0] tog_checks_reg;
  reg [BOL_MAX_QUBIT_CHECKS-1:0] tog_check_mask_reg;
  reg [BOL_AXIS_W-1:0] pack_reg;
  reg [BEAT_SLOT_W-1:0] pack_count_reg;
  reg pack_open_reg;
  reg cor_push_reg;
  reg [BOL_AXIS_W-1:0] cor_beat_reg;
  reg cut_reg;
  reg done_reg;
  reg [BOL_BP_SEEDED_W-1:0] seeded_reg;

  // Judge the slot looked up last cycle
  // The RAM holds its read data until the next read, so a slot that waits
  // for room is judged again from the same data.
  wire slot_filled = place_rd_data[BOL_BP_PLACE_VALID_BIT];
  wire [BOL_QUBIT_W-1:0] slot_qubit = place_rd_data[BOL_QUBIT_W-1:0];
  wire [ROOM_EXTRA_W-1:0] room_in_flight = {{(ROOM_EXTRA_W - 1) {1'b0}}, cor_push_reg};
  wire room_ok = {1'b0, cor_room} >= ROOM_NEEDED + room_in_flight;
  wire seed_cut = lookup_valid_reg && slot_filled && expired;
  wire seed_wait = lookup_valid_reg && slot_filled && !expired && !pack_open_reg && !room_ok;
  wire seed_take = lookup_valid_reg && slot_filled && !expired && (pack_open_reg || room_ok);

  // Pick the next negative slot
  wire [BANK_W-1:0] pick_bank = lowest_bank(remaining_reg);
  wire pick_any = remaining_reg != {BANKS{1'b0}};
  wire pick = scanning_reg && !loading_reg && pick_any && !seed_wait && !seed_cut;
  wire [BANKS-1:0] pick_clear = {{(BANKS - 1) {1'b0}}, pick} << pick_bank;
  wire [BANKS-1:0] remaining_next = remaining_reg & ~pick_clear;
  wire row_finished = scanning_reg && !loading_reg && remaining_next == {BANKS{1'b0}};
  wire scan_over = row_finished && row_reg == LAST_ROW;

  // Scan rows
  // The sign row is read one cycle ahead of its first pick, and the next row
  // loads in the cycle that picks the last negative slot of the current one.
  always @(posedge clk) begin
    if (!rst_n) begin
      scanning_reg <= 1'b0;
      loading_reg <= 1'b0;
      row_reg <= {ROW_ADDR_W{1'b0}};
      remaining_reg <= {BANKS{1'b0}};
    end else if (start) begin
      scanning_reg <= 1'b1;
      loading_reg <= 1'b1;
      row_reg <= {ROW_ADDR_W{1'b0}};
      remaining_reg <= {BANKS{1'b0}};
    end else if (seed_cut || scan_over) begin
      scanning_reg  <= 1'b0;
      remaining_reg <= {BANKS{1'b0}};
    end else if (loading_reg) begin
      loading_reg   <= 1'b0;
      remaining_reg <= sign_bits;
    end else if (row_finished) begin
      row_reg <= row_reg + 1'b1;
      remaining_reg <= sign_bits;
    end else begin
      remaining_reg <= remaining_next;
    end
  end

  // Row whose signs are read this cycle
  assign sign_row = loading_reg ? row_reg : row_reg + 1'b1;

  // Track the slot lookup
  reg [SLOT_W-1:0] pick_slot;

  always @(*) begin
    pick_slot = {SLOT_W{1'b0}};
    pick_slot[BANK_W-1:0] = pick_bank;
    pick_slot[SLOT_W-1:BANK_W] = row_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      lookup_valid_reg <= 1'b0;
    end else begin
      lookup_valid_reg <= pick || seed_wait;
    end
  end

  // Read the checks of a seeded qubit
  always @(posedge clk) begin
    if (!rst_n || start) begin
      fetch_valid_reg <= 1'b0;
      tog_valid_reg   <= 1'b0;
    end else begin
      fetch_valid_reg <= seed_take;
      tog_valid_reg   <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (seed_take) begin
      fetch_qubit_reg <= slot_qubit;
    end
  end

  // Drive one toggle per seeded qubit
  reg [BOL_MAX_QUBIT_CHECKS-1:0] check_mask_next;

  always @(*) begin : p_check_mask
    integer slot;
    for (slot = 0; slot < BOL_MAX_QUBIT_CHECKS; slot = slot + 1) begin
      check_mask_next[slot] = slot < q2c_rd_data[BOL_QUBIT_CHECKS_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      tog_qubit_reg <= fetch_qubit_reg;
      tog_checks_reg <= q2c_rd_data[BOL_Q2C_CHECK_LSB+:CHECKS_W];
      tog_check_mask_reg <= check_mask_next;
    end
  end

  // Pack seeded qubits four to a beat
  wire [BOL_SLOT_W-1:0] take_slot = {1'b1, {SLOT_PAD_W{1'b0}}, slot_qubit};
  wire pack_full = seed_take && pack_count_reg == LAST_PACK_SLOT;
  wire pipe_empty = !scanning_reg && !lookup_valid_reg && !fetch_valid_reg && !tog_valid_reg;
  wire flush_partial = active_reg && pipe_empty && pack_open_reg;
  reg [BOL_AXIS_W-1:0] pack_with_take;

  always @(*) begin
    pack_with_take = pack_reg;
    pack_with_take[pack_count_reg*BOL_SLOT_W+:BOL_SLOT_W] = take_slot;
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      pack_count_reg <= {BEAT_SLOT_W{1'b0}};
      pack_open_reg <= 1'b0;
      pack_reg <= {BOL_AXIS_W{1'b0}};
      cor_push_reg <= 1'b0;
    end else if (seed_take) begin
      pack_count_reg <= pack_count_reg + 1'b1;
      pack_open_reg <= !pack_full;
      pack_reg <= pack_full ? {BOL_AXIS_W{1'b0}} : pack_with_take;
      cor_push_reg <= pack_full;
    end else if (flush_partial) begin
      pack_count_reg <= {BEAT_SLOT_W{1'b0}};
      pack_open_reg <= 1'b0;
      pack_reg <= {BOL_AXIS_W{1'b0}};
      cor_push_reg <= 1'b1;
    end else begin
      cor_push_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (seed_take) begin
      cor_beat_reg <= pack_with_take;
    end else if (flush_partial) begin
      cor_beat_reg <= pack_reg;
    end
  end

  // Count, stop and finish
  wire finish = active_reg && pipe_empty && !pack_open_reg && !cor_push_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      cut_reg <= 1'b0;
      done_reg <= 1'b0;
      seeded_reg <= {BOL_BP_SEEDED_W{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      cut_reg <= 1'b0;
      done_reg <= 1'b0;
      seeded_reg <= {BOL_BP_SEEDED_W{1'b0}};
    end else begin
      done_reg <= finish;
      if (finish) begin
        active_reg <= 1'b0;
      end
      if (seed_cut) begin
        cut_reg <= 1'b1;
      end
      if (seed_take) begin
        seeded_reg <= seeded_reg + 1'b1;
      end
    end
  end

  assign place_rd_en = pick;
  assign place_rd_slot = pick_slot;
  assign q2c_rd_en = seed_take;
  assign q2c_rd_index = slot_qubit;
  assign tog_valid = tog_valid_reg;
  assign tog_qubit = tog_qubit_reg;
  assign tog_checks = tog_checks_reg;
  assign tog_check_mask = tog_check_mask_reg;
  assign cor_push = cor_push_reg;
  assign cor_beat = cor_beat_reg;
  assign busy = active_reg;
  assign done = done_reg;
  assign cut = cut_reg;
  assign seeded = seeded_reg;

endmodule
