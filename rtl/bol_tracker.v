// Frame and syndrome tracker

module bol_tracker (
    clk,
    rst_n,
    frame_clear,
    round_load,
    round_window,
    measured,
    tog_valid,
    tog_qubits,
    tog_qubit_mask,
    tog_checks,
    tog_check_mask,
    live,
    score_pos,
    score_neg,
    pos_weight,
    pos_zero,
    window_on,
    busy,
    frame,
    frame_syndrome
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_WINDOW = 1;

  `include "bol_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire frame_clear;
  input wire round_load;
  // A build without the window ignores the round's layer count
  /* verilator lint_off UNUSEDSIGNAL */
  input wire round_window;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MAX_GENS-1:0] measured;
  input wire tog_valid;
  input wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits;
  input wire [BOL_MAX_WEIGHT-1:0] tog_qubit_mask;
  input wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks;
  input wire [BOL_MAX_ADJ-1:0] tog_check_mask;
  output wire [MAX_GENS-1:0] live;
  output wire [MAX_GENS-1:0] score_pos;
  output wire [MAX_GENS-1:0] score_neg;
  output wire [BOL_NG_W-1:0] pos_weight;
  output wire pos_zero;
  output wire window_on;
  output wire busy;
  output wire [MAX_QUBITS-1:0] frame;
  output wire [MAX_GENS-1:0] frame_syndrome;

  // Popcount tree shape
  localparam integer GROUP_W = 16;
  localparam integer GROUPS = (MAX_GENS + GROUP_W - 1) / GROUP_W;
  localparam integer GROUP_COUNT_W = 5;
  localparam integer BLOCK_GROUPS = 8;
  localparam integer BLOCKS = (GROUPS + BLOCK_GROUPS - 1) / BLOCK_GROUPS;
  localparam integer BLOCK_COUNT_W = 8;
  localparam integer PADDED_W = BLOCKS * BLOCK_GROUPS * GROUP_W;
  localparam integer SLOT_COUNT_W = 5;

  // Frame and syndromes
  reg [MAX_QUBITS-1:0] frame_reg;
  reg [MAX_GENS-1:0] frame_syndrome_reg;
  reg [MAX_GENS-1:0] live_reg;
  reg [BOL_NG_W-1:0] weight_reg;
  reg zero_reg;

  // Load weight pipeline
  reg load_group_valid_reg;
  reg load_block_valid_reg;
  reg [BLOCKS*BLOCK_GROUPS*GROUP_COUNT_W-1:0] group_count_reg;
  reg [BLOCKS*BLOCK_COUNT_W-1:0] block_count_reg;

  // Toggle pipeline
  reg tog_input_valid_reg;
  reg [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits_reg;
  reg [BOL_MAX_WEIGHT-1:0] tog_qubit_mask_reg;
  reg [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks_reg;
  reg [BOL_MAX_ADJ-1:0] tog_check_mask_reg;
  reg tog_sample_valid_reg;
  reg [BOL_MAX_ADJ-1:0] effective_reg;
  reg [BOL_MAX_ADJ-1:0] old_pos_reg;
  reg [BOL_MAX_ADJ-1:0] old_neg_reg;
  reg tog_count_valid_reg;
  reg [SLOT_COUNT_W-1:0] rise_count_reg;
  reg [SLOT_COUNT_W-1:0] fall_count_reg;

  function [GROUP_COUNT_W-1:0] count_group;
    input [GROUP_W-1:0] bits;
    integer bit_index;
    begin
      count_group = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
        count_group = count_group + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  function [SLOT_COUNT_W-1:0] count_slots;
    input [BOL_MAX_ADJ-1:0] bits;
    integer bit_index;
    begin
      count_slots = {SLOT_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < BOL_MAX_ADJ; bit_index = bit_index + 1) begin
        count_slots = count_slots + {{(SLOT_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // Scores of the checks
  wire [MAX_GENS-1:0] load_live = measured ^ frame_syndrome_reg;
  wire [MAX_GENS-1:0] load_pos;
  wire [MAX_GENS-1:0] pos_bits;
  wire [MAX_GENS-1:0] neg_bits;
  reg  [MAX_GENS-1:0] check_toggle;

  generate
    if (HAS_WINDOW != 0) begin : g_window
      reg [MAX_GENS-1:0] pos_reg;
      reg [MAX_GENS-1:0] neg_reg;
      reg window_reg;

      // Pair the new layer with the live syndrome left by the last decode
      // The older layer is not stored. At W = 2 a check scores +1 when it
      // is set in both layers and -1 when it is clear in both.
      assign load_pos = round_window ? load_live & live_reg : load_live;
      wire [MAX_GENS-1:0] load_neg = round_window ? ~load_live & ~live_reg : ~load_live;

      // Swap the scores of every toggled check
      // A toggle flips the check in both layers, so +1 and -1 trade places
      // and a score of 0 stays.
      always @(posedge clk) begin
        if (frame_clear) begin
          pos_reg <= {MAX_GENS{1'b0}};
          neg_reg <= {MAX_GENS{1'b1}};
        end else if (round_load) begin
          pos_reg <= load_pos;
          neg_reg <= load_neg;
        end else if (tog_input_valid_reg) begin
          pos_reg <= (pos_reg & ~check_toggle) | (neg_reg & check_toggle);
          neg_reg <= (neg_reg & ~check_toggle) | (pos_reg & check_toggle);
        end
      end

      always @(posedge clk) begin
        if (!rst_n || frame_clear) begin
          window_reg <= 1'b0;
        end else if (round_load) begin
          window_reg <= round_window;
        end
      end

      assign pos_bits  = pos_reg;
      assign neg_bits  = neg_reg;
      assign window_on = window_reg;
    end else begin : g_single
      assign load_pos  = load_live;
      assign pos_bits  = live_reg;
      assign neg_bits  = ~live_reg;
      assign window_on = 1'b0;
    end
  endgenerate

  // Count the checks of score +1 in groups of 16
  reg [PADDED_W-1:0] load_padded;
  reg [BLOCKS*BLOCK_GROUPS*GROUP_COUNT_W-1:0] group_count_next;

  always @(*) begin : group_count
    integer index;
    load_padded = {PADDED_W{1'b0}};
    load_padded[MAX_GENS-1:0] = load_pos;
    for (index = 0; index < BLOCKS * BLOCK_GROUPS; index = index + 1) begin
      group_count_next[index*GROUP_COUNT_W+:GROUP_COUNT_W] =
          count_group(load_padded[index*GROUP_W+:GROUP_W]);
    end
  end

  // Add eight group counts per block
  reg [BLOCKS*BLOCK_COUNT_W-1:0] block_count_next;

  always @(*) begin : block_count
    integer index;
    integer slot;
    reg [BLOCK_COUNT_W-1:0] block_sum;
    for (index = 0; index < BLOCKS; index = index + 1) begin
      block_sum = {BLOCK_COUNT_W{1'b0}};
      for (slot = 0; slot < BLOCK_GROUPS; slot = slot + 1) begin
        block_sum = block_sum + {{(BLOCK_COUNT_W - GROUP_COUNT_W) {1'b0}},
            group_count_reg[(index*BLOCK_GROUPS+slot)*GROUP_COUNT_W+:GROUP_COUNT_W]};
      end
      block_count_next[index*BLOCK_COUNT_W+:BLOCK_COUNT_W] = block_sum;
    end
  end

  // Add the block counts
  reg [BOL_NG_W-1:0] load_weight_next;

  always @(*) begin : load_weight
    integer index;
    load_weight_next = {BOL_NG_W{1'b0}};
    for (index = 0; index < BLOCKS; index = index + 1) begin
      load_weight_next = load_weight_next + {{(BOL_NG_W - BLOCK_COUNT_W) {1'b0}},
          block_count_reg[index*BLOCK_COUNT_W+:BLOCK_COUNT_W]};
    end
  end

  // Decode the registered toggles
  reg [ MAX_QUBITS-1:0] qubit_toggle;
  reg [BOL_MAX_ADJ-1:0] old_pos_next;
  reg [BOL_MAX_ADJ-1:0] old_neg_next;

  always @(*) begin : toggle_decode
    integer slot;
    reg [MAX_GENS-1:0] check_select;
    check_toggle = {MAX_GENS{1'b0}};
    qubit_toggle = {MAX_QUBITS{1'b0}};
    old_pos_next = {BOL_MAX_ADJ{1'b0}};
    old_neg_next = {BOL_MAX_ADJ{1'b0}};
    for (slot = 0; slot < BOL_MAX_ADJ; slot = slot + 1) begin
      check_select = {{(MAX_GENS - 1) {1'b0}}, 1'b1} <<
          tog_checks_reg[slot*BOL_CHECK_W+:BOL_CHECK_W];
      if (tog_check_mask_reg[slot]) begin
        check_toggle = check_toggle ^ check_select;
      end
      old_pos_next[slot] = |(pos_bits & check_select);
      old_neg_next[slot] = HAS_WINDOW != 0 ? |(neg_bits & check_select) : !old_pos_next[slot];
    end
    for (slot = 0; slot < BOL_MAX_WEIGHT; slot = slot + 1) begin
      if (tog_qubit_mask_reg[slot]) begin
        qubit_toggle = qubit_toggle ^ ({{(MAX_QUBITS - 1) {1'b0}}, 1'b1} <<
            tog_qubits_reg[slot*BOL_QUBIT_W+:BOL_QUBIT_W]);
      end
    end
  end

  // Mark the check slots that really change a bit
  // A check listed twice in one toggle cancels out, so only the first copy of
  // an index counts, and only when the index appears an odd number of times.
  reg [BOL_MAX_ADJ-1:0] effective_next;

  always @(*) begin : toggle_dedupe
    integer slot;
    integer other;
    reg repeated;
    reg parity;
    for (slot = 0; slot < BOL_MAX_ADJ; slot = slot + 1) begin
      repeated = 1'b0;
      parity   = 1'b0;
      for (other = 0; other < BOL_MAX_ADJ; other = other + 1) begin
        if (tog_check_mask_reg[other] &&
            tog_checks_reg[other*BOL_CHECK_W+:BOL_CHECK_W] ==
            tog_checks_reg[slot*BOL_CHECK_W+:BOL_CHECK_W]) begin
          parity = ~parity;
          if (other < slot) begin
            repeated = 1'b1;
          end
        end
      end
      effective_next[slot] = tog_check_mask_reg[slot] && !repeated && parity &&
          ({{(32 - BOL_CHECK_W) {1'b0}}, tog_checks_reg[slot*BOL_CHECK_W+:BOL_CHECK_W]} <
           MAX_GENS);
    end
  end

  // Count the checks that gain and lose score +1
  wire [SLOT_COUNT_W-1:0] rise_count_next = count_slots(effective_reg & old_neg_reg);
  wire [SLOT_COUNT_W-1:0] fall_count_next = count_slots(effective_reg & old_pos_reg);

  // Pipeline valid flags
  always @(posedge clk) begin
    if (!rst_n || frame_clear || round_load) begin
      tog_input_valid_reg  <= 1'b0;
      tog_sample_valid_reg <= 1'b0;
      tog_count_valid_reg  <= 1'b0;
    end else begin
      tog_input_valid_reg  <= tog_valid;
      tog_sample_valid_reg <= tog_input_valid_reg;
      tog_count_valid_reg  <= tog_sample_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || frame_clear) begin
      load_group_valid_reg <= 1'b0;
      load_block_valid_reg <= 1'b0;
    end else begin
      load_group_valid_reg <= round_load;
      load_block_valid_reg <= load_group_valid_reg;
    end
  end

  // Toggle datapath registers
  always @(posedge clk) begin
    if (tog_valid) begin
      tog_qubits_reg     <= tog_qubits;
      tog_qubit_mask_reg <= tog_qubit_mask;
      tog_checks_reg     <= tog_checks;
      tog_check_mask_reg <= tog_check_mask;
    end
    if (tog_input_valid_reg) begin
      effective_reg <= effective_next;
      old_pos_reg   <= old_pos_next;
      old_neg_reg   <= old_neg_next;
    end
    if (tog_sample_valid_reg) begin
      rise_count_reg <= rise_count_next;
      fall_count_reg <= fall_count_next;
    end
  end

  // Load weight datapath registers
  always @(posedge clk) begin
    if (round_load) begin
      group_count_reg <= group_count_next;
    end
    if (load_group_valid_reg) begin
      block_count_reg <= block_count_next;
    end
  end

  // Frame, frame syndrome and live syndrome
  // These hold code state across a reset and are zeroed by frame_clear
  // during a code load.
  always @(posedge clk) begin
    if (frame_clear) begin
      frame_reg          <= {MAX_QUBITS{1'b0}};
      frame_syndrome_reg <= {MAX_GENS{1'b0}};
      live_reg           <= {MAX_GENS{1'b0}};
    end else if (round_load) begin
      live_reg <= load_live;
    end else if (tog_input_valid_reg) begin
      frame_reg          <= frame_reg ^ qubit_toggle;
      frame_syndrome_reg <= frame_syndrome_reg ^ check_toggle;
      live_reg           <= live_reg ^ check_toggle;
    end
  end

  // Count of checks with score +1
  wire [BOL_NG_W-1:0] toggle_weight_next = weight_reg +
      {{(BOL_NG_W - SLOT_COUNT_W) {1'b0}}, rise_count_reg} -
      {{(BOL_NG_W - SLOT_COUNT_W) {1'b0}}, fall_count_reg};

  always @(posedge clk) begin
    if (!rst_n || frame_clear) begin
      weight_reg <= {BOL_NG_W{1'b0}};
      zero_reg   <= 1'b1;
    end else if (load_block_valid_reg) begin
      weight_reg <= load_weight_next;
      zero_reg   <= load_weight_next == {BOL_NG_W{1'b0}};
    end else if (tog_count_valid_reg) begin
      weight_reg <= toggle_weight_next;
      zero_reg   <= toggle_weight_next == {BOL_NG_W{1'b0}};
    end
  end

  assign live = live_reg;
  assign score_pos = pos_bits;
  assign score_neg = neg_bits;
  assign pos_weight = weight_reg;
  assign pos_zero = zero_reg;
  assign busy = load_group_valid_reg | load_block_valid_reg | tog_input_valid_reg |
      tog_sample_valid_reg | tog_count_valid_reg;
  assign frame = frame_reg;
  assign frame_syndrome = frame_syndrome_reg;

endmodule
