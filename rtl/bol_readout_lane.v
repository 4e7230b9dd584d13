// Readout datapath of one lane

module bol_readout_lane (
    clk,
    rst_n,
    capture,
    data,
    fold,
    frame,
    frame_syndrome,
    walk_en,
    walk_row,
    walk_rd_data,
    residual,
    tog_enable,
    tog_valid,
    tog_qubits,
    tog_qubit_mask,
    room,
    parity,
    busy,
    wr_valid,
    wr_index,
    wr_data,
    tbl_clear,
    clear_busy
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer MAX_LOGICALS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Banks, rows and mask words
  localparam integer BANKS = BOL_READOUT_BANKS;
  localparam integer BANK_W = BOL_READOUT_BANK_W;
  localparam integer ROWS = (MAX_QUBITS + BANKS - 1) / BANKS;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer ROW_IN_W = BOL_QUBIT_W - BANK_W;
  localparam integer DATA_W = ROWS * BANKS;
  localparam integer WORD_W = BOL_LOGICAL_WORD_W;
  localparam integer WORDS = MAX_LOGICALS / WORD_W;
  localparam integer PARITY_W = WORDS * WORD_W;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];

  // Each row's check lists return across the lane border, after the code
  // tables' read
  localparam integer WALK_LATENCY = BOL_BORDER_IN + 1 + BOL_BORDER_OUT;

  // Check slots of one walk row, split in two halves for the XOR trees
  localparam integer CHECKS = BOL_MAX_QUBIT_CHECKS;
  localparam integer SLOTS = BANKS * CHECKS;
  localparam integer HALF_SLOTS = SLOTS / 2;

  // Toggle queue
  // A seed that opens a correction beat may be followed by three more
  // seeded qubits without a room check, and two toggles can be in flight
  // behind the room test. The lane also sees room BOL_BORDER_IN cycles late
  // and its toggles arrive BOL_BORDER_OUT cycles late, one per cycle at
  // most, so up to LATE_TOGGLES toggles arrive after the last cycle that
  // shows room. Room is shown only while at most one entry waits, so that
  // entry, a push in that cycle and the late toggles fit the queue.
  localparam integer LATE_TOGGLES = 6 + BOL_BORDER_IN + BOL_BORDER_OUT;
  localparam integer QUEUE_DEPTH = LATE_TOGGLES + 2;
  localparam integer QUEUE_FREE_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer ROOM_FREE_VALUE = QUEUE_DEPTH - 1;
  localparam [QUEUE_FREE_W-1:0] ROOM_FREE = ROOM_FREE_VALUE[QUEUE_FREE_W-1:0];
  localparam integer QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;
  localparam integer DRAIN_ROUND_W = $clog2(BOL_MAX_WEIGHT);
  localparam integer ROUNDS_W = BOL_MAX_WEIGHT * DRAIN_ROUND_W;
  localparam integer BANK_COUNT_W = $clog2(BOL_MAX_WEIGHT + 1);
  localparam integer ENTRY_W = QUBITS_W + BOL_MAX_WEIGHT + ROUNDS_W + DRAIN_ROUND_W;
  localparam integer MASK_LSB = QUBITS_W;
  localparam integer ROUNDS_LSB = MASK_LSB + BOL_MAX_WEIGHT;
  localparam integer LAST_LSB = ROUNDS_LSB + ROUNDS_W;

  input wire clk;
  input wire rst_n;
  input wire capture;
  input wire [MAX_QUBITS-1:0] data;
  input wire fold;
  input wire [MAX_QUBITS-1:0] frame;
  input wire [MAX_GENS-1:0] frame_syndrome;
  input wire walk_en;
  // Builds below the largest use only the low row bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ROW_IN_W-1:0] walk_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS*BOL_Q2C_W-1:0] walk_rd_data;
  output wire [MAX_GENS-1:0] residual;
  input wire tog_enable;
  input wire tog_valid;
  input wire [QUBITS_W-1:0] tog_qubits;
  input wire [BOL_MAX_WEIGHT-1:0] tog_qubit_mask;
  output wire room;
  output wire [PARITY_W-1:0] parity;
  output wire busy;
  input wire wr_valid;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] wr_index;
  input wire [WORD_W-1:0] wr_data;
  input wire tbl_clear;
  output wire clear_busy;

  // Captured data and the walk's bits on their way to the check lists
  reg [DATA_W-1:0] bits_reg;
  reg [WALK_LATENCY-1:0] walk_valid_reg;
  reg [WALK_LATENCY*BANKS-1:0] walk_bits_reg;

  // Check slots of the row read last cycle
  reg slots_valid_reg;
  reg [SLOTS*BOL_CHECK_W-1:0] slot_check_reg;
  reg [SLOTS-1:0] slot_en_reg;

  // Toggles of the two halves and the syndrome they build
  reg halves_valid_reg;
  reg [MAX_GENS-1:0] half_low_reg;
  reg [MAX_GENS-1:0] half_high_reg;
  reg [MAX_GENS-1:0] residual_reg;

  // Mask reads and the parity
  reg [BANKS-1:0] read_sel_reg;
  reg mask_sum_valid_reg;
  reg [PARITY_W-1:0] mask_sum_reg;
  reg [PARITY_W-1:0] parity_reg;

  // Toggle entry being drained and its slots' drain rounds
  reg current_valid_reg;
  reg [QUBITS_W-1:0] current_qubits_reg;
  reg [BOL_MAX_WEIGHT-1:0] current_mask_reg;
  reg [ROUNDS_W-1:0] current_rounds_reg;
  reg [DRAIN_ROUND_W-1:0] current_last_reg;
  reg [DRAIN_ROUND_W-1:0] drain_round_reg;

  // Table clear
  reg clear_busy_reg;
  reg clear_tail_reg;
  reg [ROW_W-1:0] clear_row_reg;

  // Mask writes at the lane
  reg in_valid_reg;
  // The top index bits name qubits that only the largest build has
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BOL_TBL_EXT_INDEX_W-1:0] in_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_W-1:0] in_data_reg;

  // Apply the frame a cycle after the capture, then shift one row per walk step
  // The frame crosses the lane border, so its value in the capture cycle
  // can be stale and only the next cycle's is final.
  wire [BANKS-1:0] walk_bits = bits_reg[BANKS-1:0];
  wire [DATA_W-1:0] data_padded = {{(DATA_W - MAX_QUBITS) {1'b0}}, data};
  wire [DATA_W-1:0] frame_padded = {{(DATA_W - MAX_QUBITS) {1'b0}}, frame};

  always @(posedge clk) begin
    if (capture) begin
      bits_reg <= data_padded;
    end else if (fold) begin
      bits_reg <= bits_reg ^ frame_padded;
    end else if (walk_en) begin
      bits_reg <= bits_reg >> BANKS;
    end
  end

  // Delay each row's bits to meet its check lists
  wire walk_row_valid = walk_valid_reg[WALK_LATENCY-1];
  wire [BANKS-1:0] walk_row_bits = walk_bits_reg[(WALK_LATENCY-1)*BANKS+:BANKS];
  wire walk_in_flight = walk_valid_reg != {WALK_LATENCY{1'b0}};

  always @(posedge clk) begin : walk_valid_delay
    integer stage;
    if (!rst_n) begin
      walk_valid_reg <= {WALK_LATENCY{1'b0}};
    end else begin
      walk_valid_reg[0] <= walk_en;
      for (stage = 1; stage < WALK_LATENCY; stage = stage + 1) begin
        walk_valid_reg[stage] <= walk_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : walk_bits_delay
    integer stage;
    if (walk_en || walk_in_flight) begin
      walk_bits_reg[0+:BANKS] <= walk_bits;
      for (stage = 1; stage < WALK_LATENCY; stage = stage + 1) begin
        walk_bits_reg[stage*BANKS+:BANKS] <= walk_bits_reg[(stage-1)*BANKS+:BANKS];
      end
    end
  end

  // Enable the check slots of the set bits
  reg [SLOTS*BOL_CHECK_W-1:0] slot_check_next;
  reg [SLOTS-1:0] slot_en_next;

  always @(*) begin : slot_fields
    integer bank;
    integer slot;
    reg [BOL_QUBIT_CHECKS_W-1:0] count;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      count = walk_rd_data[bank*BOL_Q2C_W+:BOL_QUBIT_CHECKS_W];
      for (slot = 0; slot < CHECKS; slot = slot + 1) begin
        slot_check_next[(bank*CHECKS+slot)*BOL_CHECK_W+:BOL_CHECK_W] =
            walk_rd_data[bank*BOL_Q2C_W+BOL_Q2C_CHECK_LSB+slot*BOL_CHECK_W+:BOL_CHECK_W];
        slot_en_next[bank*CHECKS+slot] = walk_row_bits[bank] && slot < count;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_valid_reg <= 1'b0;
    end else begin
      slots_valid_reg <= walk_row_valid;
    end
  end

  always @(posedge clk) begin
    if (walk_row_valid) begin
      slot_check_reg <= slot_check_next;
      slot_en_reg <= slot_en_next;
    end
  end

  // Decode each half of the slots into check toggles
  // A decode and a 32-input XOR tree fit one stage, and the two halves meet
  // the syndrome in the next.
  reg [MAX_GENS-1:0] half_low_next;
  reg [MAX_GENS-1:0] half_high_next;

  always @(*) begin : half_decode
    integer slot;
    reg [MAX_GENS-1:0] one;
    one = {{(MAX_GENS - 1) {1'b0}}, 1'b1};
    half_low_next = {MAX_GENS{1'b0}};
    half_high_next = {MAX_GENS{1'b0}};
    for (slot = 0; slot < HALF_SLOTS; slot = slot + 1) begin
      if (slot_en_reg[slot]) begin
        half_low_next = half_low_next ^ (one << slot_check_reg[slot*BOL_CHECK_W+:BOL_CHECK_W]);
      end
      if (slot_en_reg[HALF_SLOTS+slot]) begin
        half_high_next = half_high_next ^
            (one << slot_check_reg[(HALF_SLOTS+slot)*BOL_CHECK_W+:BOL_CHECK_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      halves_valid_reg <= 1'b0;
    end else begin
      halves_valid_reg <= slots_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (slots_valid_reg) begin
      half_low_reg  <= half_low_next;
      half_high_reg <= half_high_next;
    end
  end

  // Build the residual syndrome on top of the frame syndrome
  always @(posedge clk) begin
    if (fold) begin
      residual_reg <= frame_syndrome;
    end else if (halves_valid_reg) begin
      residual_reg <= residual_reg ^ half_low_reg ^ half_high_reg;
    end
  end

  // Queue the frame toggles of the decode
  // Qubits past the table are dropped, as the tracker drops them.
  reg [BOL_MAX_WEIGHT-1:0] tog_mask_in;

  always @(*) begin : toggle_range
    integer slot;
    for (slot = 0; slot < BOL_MAX_WEIGHT; slot = slot + 1) begin
      tog_mask_in[slot] = tog_qubit_mask[slot] &&
          {{(32 - BOL_QUBIT_W) {1'b0}}, tog_qubits[slot*BOL_QUBIT_W+:BOL_QUBIT_W]} < MAX_QUBITS;
    end
  end

  // Give each slot of a toggle its drain round
  // Every bank takes its lowest pending slot each cycle, so a slot drains in
  // the round given by the slots below it in its bank, and the toggle's last
  // round by its fullest bank. Both are worked out before the toggle is
  // queued, so that neither the pop nor the pick waits on a bank compare. A
  // qubit listed twice in one toggle drains in two rounds, so its mask row
  // cancels as its frame bit does.
  reg [ROUNDS_W-1:0] tog_rounds;
  reg [BANKS*BANK_COUNT_W-1:0] tog_bank_counts;
  reg [BOL_MAX_WEIGHT-1:0] tog_rounds_used;
  reg [DRAIN_ROUND_W-1:0] tog_last;

  always @(*) begin : toggle_schedule
    integer slot;
    integer lower;
    integer index;
    integer round;
    reg [BANK_W-1:0] bank;
    reg [DRAIN_ROUND_W-1:0] count;
    tog_rounds = {ROUNDS_W{1'b0}};
    tog_bank_counts = {(BANKS * BANK_COUNT_W) {1'b0}};
    for (slot = 0; slot < BOL_MAX_WEIGHT; slot = slot + 1) begin
      bank  = tog_qubits[slot*BOL_QUBIT_W+:BANK_W];
      count = {DRAIN_ROUND_W{1'b0}};
      for (lower = 0; lower < slot; lower = lower + 1) begin
        if (tog_mask_in[lower] && tog_qubits[lower*BOL_QUBIT_W+:BANK_W] == bank) begin
          count = count + 1'b1;
        end
      end
      tog_rounds[slot*DRAIN_ROUND_W+:DRAIN_ROUND_W] = count;
      for (index = 0; index < BANKS; index = index + 1) begin
        if (tog_mask_in[slot] && bank == index[BANK_W-1:0]) begin
          tog_bank_counts[index*BANK_COUNT_W+:BANK_COUNT_W] =
              tog_bank_counts[index*BANK_COUNT_W+:BANK_COUNT_W] + 1'b1;
        end
      end
    end

    // Round j is used while some bank holds more than j slots, and the used
    // rounds run from zero without a gap
    tog_rounds_used = {BOL_MAX_WEIGHT{1'b0}};
    for (round = 0; round < BOL_MAX_WEIGHT; round = round + 1) begin
      for (index = 0; index < BANKS; index = index + 1) begin
        if (tog_bank_counts[index*BANK_COUNT_W+:BANK_COUNT_W] > round[BANK_COUNT_W-1:0]) begin
          tog_rounds_used[round] = 1'b1;
        end
      end
    end
    tog_last = {DRAIN_ROUND_W{1'b0}};
    for (round = 1; round < BOL_MAX_WEIGHT; round = round + 1) begin
      if (tog_rounds_used[round]) begin
        tog_last = round[DRAIN_ROUND_W-1:0];
      end
    end
  end

  wire queue_push = tog_enable && tog_valid && tog_mask_in != {BOL_MAX_WEIGHT{1'b0}};
  // The room output keeps pushes off a full queue, and the bound checker
  // watches the full flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_FREE_W-1:0] queue_free;
  wire queue_pop;
  wire [ENTRY_W-1:0] queue_head;
  wire queue_empty;

  bol_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data({tog_last, tog_rounds, tog_mask_in, tog_qubits}),
      .full     (queue_full),
      .free     (queue_free),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty)
  );

  // Take the next entry after the current one's last round
  wire current_done = !current_valid_reg || drain_round_reg == current_last_reg;
  assign queue_pop = current_done && !queue_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      current_valid_reg <= 1'b0;
      drain_round_reg   <= {DRAIN_ROUND_W{1'b0}};
    end else if (current_done) begin
      current_valid_reg <= !queue_empty;
      drain_round_reg   <= {DRAIN_ROUND_W{1'b0}};
    end else begin
      drain_round_reg <= drain_round_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      current_qubits_reg <= queue_head[QUBITS_W-1:0];
      current_mask_reg   <= queue_head[MASK_LSB+:BOL_MAX_WEIGHT];
      current_rounds_reg <= queue_head[ROUNDS_LSB+:ROUNDS_W];
      current_last_reg   <= queue_head[LAST_LSB+:DRAIN_ROUND_W];
    end
  end

  // Read the mask rows of this round's slots, one per bank
  reg [BANKS-1:0] drain_sel;
  reg [BANKS*ROW_W-1:0] drain_rows;
  reg [BOL_MAX_WEIGHT-1:0] drain_taken;

  always @(*) begin : drain_pick
    integer slot;
    integer index;
    // Queued qubits are below the build's size, so the top bits go unread
    /* verilator lint_off UNUSEDSIGNAL */
    reg [BOL_QUBIT_W-1:0] qubit;
    /* verilator lint_on UNUSEDSIGNAL */
    drain_sel   = {BANKS{1'b0}};
    drain_rows  = {(BANKS * ROW_W) {1'b0}};
    drain_taken = {BOL_MAX_WEIGHT{1'b0}};
    for (slot = 0; slot < BOL_MAX_WEIGHT; slot = slot + 1) begin
      qubit = current_qubits_reg[slot*BOL_QUBIT_W+:BOL_QUBIT_W];
      drain_taken[slot] = current_valid_reg && current_mask_reg[slot] &&
          current_rounds_reg[slot*DRAIN_ROUND_W+:DRAIN_ROUND_W] == drain_round_reg;
      for (index = 0; index < BANKS; index = index + 1) begin
        if (drain_taken[slot] && qubit[BANK_W-1:0] == index[BANK_W-1:0]) begin
          drain_sel[index] = 1'b1;
          drain_rows[index*ROW_W+:ROW_W] = drain_rows[index*ROW_W+:ROW_W] | qubit[BANK_W+:ROW_W];
        end
      end
    end
  end

  // Table clear rows
  // The clear writes through the write stages, so its last row lands a
  // cycle after the counter stops and clear_busy covers that cycle too.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_reg <= 1'b0;
      clear_tail_reg <= 1'b0;
      clear_row_reg  <= {ROW_W{1'b0}};
    end else begin
      clear_tail_reg <= clear_busy_reg;
      if (tbl_clear) begin
        clear_busy_reg <= 1'b1;
        clear_row_reg  <= {ROW_W{1'b0}};
      end else if (clear_busy_reg) begin
        if (clear_row_reg == LAST_ROW) begin
          clear_busy_reg <= 1'b0;
        end
        clear_row_reg <= clear_row_reg + 1'b1;
      end
    end
  end

  // Register the mask writes
  // Each word's banks register the write again below, and a write lands two
  // cycles after it arrives. A clear drops a write still in flight, which it
  // would zero anyway.
  always @(posedge clk) begin
    if (!rst_n || tbl_clear) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      in_index_reg <= wr_index;
      in_data_reg  <= wr_data;
    end
  end

  // Mask table writes, entry = qubit * 4 + word
  wire [BOL_LOGICAL_WORD_SEL_W-1:0] wr_word = in_index_reg[BOL_LOGICAL_WORD_SEL_W-1:0];
  wire [BANK_W-1:0] wr_bank = in_index_reg[BOL_LOGICAL_WORD_SEL_W+:BANK_W];
  wire [ROW_W-1:0] wr_row = in_index_reg[BOL_LOGICAL_WORD_SEL_W+BANK_W+:ROW_W];

  // Stage the writes of each word's banks
  wire [WORDS*BANKS-1:0] word_write_bits;
  wire [WORDS*ROW_W-1:0] word_rows;
  wire [WORDS*WORD_W-1:0] word_data;

  genvar bank;
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word_write
      localparam [BOL_LOGICAL_WORD_SEL_W-1:0] WORD_ID = word;
      reg [BANKS-1:0] write_reg;
      reg [ROW_W-1:0] row_reg;
      reg [WORD_W-1:0] data_reg;
      wire word_hit = in_valid_reg && wr_word == WORD_ID;
      wire [BANKS-1:0] select = {{(BANKS - 1) {1'b0}}, word_hit} << wr_bank;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg <= {BANKS{1'b0}};
        end else begin
          write_reg <= clear_busy_reg ? {BANKS{1'b1}} : select;
        end
      end

      always @(posedge clk) begin
        if (clear_busy_reg) begin
          row_reg  <= clear_row_reg;
          data_reg <= {WORD_W{1'b0}};
        end else if (word_hit) begin
          row_reg  <= wr_row;
          data_reg <= in_data_reg;
        end
      end

      assign word_write_bits[word*BANKS+:BANKS] = write_reg;
      assign word_rows[word*ROW_W+:ROW_W] = row_reg;
      assign word_data[word*WORD_W+:WORD_W] = data_reg;
    end
  endgenerate

  // Mask banks, one RAM per bank and word
  // The walk reads the banks of the set bits of its row, and the drain the
  // banks of its picked qubits. The two never meet, since toggles are taken
  // only after the walk.
  wire [BANKS-1:0] read_sel = walk_en ? walk_bits : drain_sel;
  wire [BANKS*PARITY_W-1:0] mask_rdata;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [ROW_W-1:0] read_row = walk_en ? walk_row[ROW_W-1:0] : drain_rows[bank*ROW_W+:ROW_W];

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        wire ram_we = word_write_bits[word*BANKS+bank];
        wire ram_en = ram_we || read_sel[bank];
        wire [ROW_W-1:0] ram_addr = ram_we ? word_rows[word*ROW_W+:ROW_W] : read_row;

        bol_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(ROWS)
        ) u_mask_ram (
            .clk  (clk),
            .en   (ram_en),
            .we   (ram_we),
            .addr (ram_addr),
            .wdata(word_data[word*WORD_W+:WORD_W]),
            .rdata(mask_rdata[bank*PARITY_W+word*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // Sum the mask rows read last cycle
  reg [PARITY_W-1:0] mask_sum_next;

  always @(*) begin : mask_sum
    integer index;
    mask_sum_next = {PARITY_W{1'b0}};
    for (index = 0; index < BANKS; index = index + 1) begin
      if (read_sel_reg[index]) begin
        mask_sum_next = mask_sum_next ^ mask_rdata[index*PARITY_W+:PARITY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sel_reg <= {BANKS{1'b0}};
      mask_sum_valid_reg <= 1'b0;
    end else begin
      read_sel_reg <= read_sel;
      mask_sum_valid_reg <= read_sel_reg != {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (read_sel_reg != {BANKS{1'b0}}) begin
      mask_sum_reg <= mask_sum_next;
    end
  end

  // Accumulate the parity
  always @(posedge clk) begin
    if (capture) begin
      parity_reg <= {PARITY_W{1'b0}};
    end else if (mask_sum_valid_reg) begin
      parity_reg <= parity_reg ^ mask_sum_reg;
    end
  end

  assign residual = residual_reg;
  assign parity = parity_reg;
  assign room = queue_free >= ROOM_FREE;
  assign busy = walk_in_flight || slots_valid_reg || halves_valid_reg || current_valid_reg ||
      !queue_empty || read_sel_reg != {BANKS{1'b0}} || mask_sum_valid_reg;
  assign clear_busy = clear_busy_reg || clear_tail_reg;

endmodule
