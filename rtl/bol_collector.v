// Candidate collector

module bol_collector (
    clk,
    rst_n,
    num_gens,
    num_checks,
    epoch_start,
    epoch_first,
    abort,
    live,
    changed_valid,
    changed_checks,
    changed_mask,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    adj_hold,
    adj_rd_en,
    adj_rd_index,
    disp_valid,
    disp_gen,
    busy,
    done,
    overflow,
    set_empty
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BOL_NG_W-1:0] num_gens;
  input wire [BOL_NG_W-1:0] num_checks;
  input wire epoch_start;
  input wire epoch_first;
  // The port name abort is also a C library name, which the lint flags
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  input wire [MAX_GENS-1:0] live;
  input wire changed_valid;
  input wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  input wire [BOL_MAX_ADJ-1:0] changed_mask;
  output wire c2g_rd_en;
  output wire [BOL_CHECK_W-1:0] c2g_rd_index;
  input wire [BOL_C2G_W-1:0] c2g_rd_data;
  input wire adj_hold;
  output wire [NUM_ENGINES-1:0] adj_rd_en;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES-1:0] disp_valid;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen;
  output wire busy;
  output wire done;
  output wire overflow;
  output wire set_empty;

  // Probe lanes and slot groups of a check-to-generator entry
  // Builds of fewer than 64 generators probe four at a time, which keeps the
  // formal model small.
  localparam integer PROBES = (MAX_GENS < 64) ? 4 : 8;
  localparam integer PROBE_W = (MAX_GENS < 64) ? 2 : 3;
  localparam integer SLOTS = BOL_MAX_CHECK_GENS;
  localparam integer GROUPS = SLOTS / PROBES;
  localparam integer BUCKET_W = 6;
  localparam integer SET_INDEX_W = (MAX_GENS > 1) ? $clog2(MAX_GENS) : 1;

  // Live syndrome words for the first walk
  localparam integer WORD_W = (MAX_GENS < 32) ? MAX_GENS : 32;
  localparam integer WORD_BIT_W = (WORD_W > 1) ? $clog2(WORD_W) : 1;
  localparam integer WORDS = (MAX_GENS + WORD_W - 1) / WORD_W;
  localparam integer LIVE_W = WORDS * WORD_W;
  localparam integer WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // Dispatch queue of probe vectors
  localparam integer QUEUE_DEPTH = (MAX_GENS < 64) ? 4 : 8;
  localparam integer QUEUE_PTR_W = (MAX_GENS < 64) ? 2 : 3;
  localparam integer QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam integer WINDOW = 2 * PROBES;
  localparam integer PAIRS = WINDOW * (WINDOW - 1) / 2;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [QUEUE_PTR_W-1:0] PTR_TWO = 2;

  // Generator limit of the lane, no larger than the build
  localparam [BOL_NG_W-1:0] BUILD_GENS = MAX_GENS[BOL_NG_W-1:0];
  wire [BOL_NG_W-1:0] gen_limit = (num_gens < BUILD_GENS) ? num_gens : BUILD_GENS;

  // Bucket hashes, both XOR folds of the generator index
  function [BUCKET_W-1:0] hash_first;
    input [BOL_GEN_W-1:0] gen;
    begin
      hash_first = gen[5:0] ^ {gen[8:6], gen[9:7]};
    end
  endfunction

  function [BUCKET_W-1:0] hash_second;
    input [BOL_GEN_W-1:0] gen;
    begin
      hash_second = gen[9:4] ^ {gen[1:0], gen[3:0]};
    end
  endfunction

  function [BOL_ADJ_BANK_W-1:0] adj_bank;
    input [BOL_GEN_W-1:0] gen;
    begin
      adj_bank = gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
    end
  endfunction

  // Epoch state
  reg epoch_active_reg;
  reg first_reg;
  reg sweep_reg;
  reg done_reg;
  reg overflow_reg;
  wire restart = epoch_start || abort;

  // Probe results from the hash set
  wire probe_insert;
  wire [PROBES-1:0] probe_valid;
  reg [PROBES*BOL_GEN_W-1:0] probe_gen;
  reg [PROBES*BUCKET_W-1:0] probe_first;
  reg [PROBES*BUCKET_W-1:0] probe_second;
  wire [PROBES-1:0] probe_hit;
  wire [PROBES-1:0] probe_added;
  wire [PROBES-1:0] probe_retry;
  wire [PROBES-1:0] probe_full;
  wire set_full = |probe_full;

  // Changed checks of the last commit
  reg changed_seen_reg;
  reg [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks_reg;
  reg [BOL_MAX_ADJ-1:0] changed_keep_reg;
  reg [BOL_MAX_ADJ-1:0] list_pending_reg;
  reg [BOL_MAX_ADJ-1:0] changed_keep;

  // Keep the slots that name a check of the lane
  always @(*) begin : p_changed_keep
    integer k;
    reg [BOL_CHECK_W-1:0] check;
    for (k = 0; k < BOL_MAX_ADJ; k = k + 1) begin
      check = changed_checks[k*BOL_CHECK_W+:BOL_CHECK_W];
      changed_keep[k] = changed_mask[k] && {1'b0, check} < num_checks && {1'b0, check} < BUILD_GENS;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      changed_seen_reg <= 1'b0;
    end else if (epoch_start) begin
      changed_seen_reg <= 1'b0;
    end else if (changed_valid) begin
      changed_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (changed_valid) begin
      changed_checks_reg <= changed_checks;
      changed_keep_reg   <= changed_keep;
    end
  end

  // Copy the list of the starting epoch
  // The next epoch's list can arrive while this walk runs, so the walk
  // reads its own copy rather than the list register.
  reg [BOL_MAX_ADJ*BOL_CHECK_W-1:0] walk_checks_reg;

  always @(posedge clk) begin
    if (epoch_start) begin
      walk_checks_reg <= changed_valid ? changed_checks : changed_checks_reg;
    end
  end

  // Live syndrome words, cut at num_checks
  wire [31:0] checks_word = {
    {(32 - BOL_NG_W + WORD_BIT_W) {1'b0}}, num_checks[BOL_NG_W-1:WORD_BIT_W]
  };
  wire [WORD_BIT_W-1:0] checks_bit = num_checks[WORD_BIT_W-1:0];
  wire [WORD_W-1:0] partial_word = ~({WORD_W{1'b1}} << checks_bit);
  reg [LIVE_W-1:0] live_kept;
  wire [LIVE_W-1:0] live_words;

  // Pad the live syndrome to whole words
  // A build whose MAX_GENS is not a multiple of the word leaves the last
  // word partly filled, and its upper bits must never be walked.
  generate
    if (LIVE_W > MAX_GENS) begin : g_live_pad
      assign live_words = {{(LIVE_W - MAX_GENS) {1'b0}}, live};
    end else begin : g_live_full
      assign live_words = live;
    end
  endgenerate

  always @(*) begin : p_live_kept
    integer w;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (w < checks_word) begin
        live_kept[w*WORD_W+:WORD_W] = live_words[w*WORD_W+:WORD_W];
      end else if (w == checks_word) begin
        live_kept[w*WORD_W+:WORD_W] = live_words[w*WORD_W+:WORD_W] & partial_word;
      end else begin
        live_kept[w*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  end

  // Set bits of the first epoch, a word at a time
  reg [LIVE_W-1:0] live_pending_reg;
  reg [WORD_W-1:0] word_reg;
  // A one-word build walks the bit index alone
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_INDEX_W-1:0] word_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORDS-1:0] word_any;
  reg [WORDS-1:0] word_pick;
  reg [WORD_INDEX_W-1:0] pick_index;
  reg [WORD_W-1:0] pick_word;

  always @(*) begin : p_word_pick
    integer w;
    reg seen;
    seen = 1'b0;
    pick_index = {WORD_INDEX_W{1'b0}};
    pick_word = {WORD_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      word_any[w]  = |live_pending_reg[w*WORD_W+:WORD_W];
      word_pick[w] = word_any[w] && !seen;
      if (word_pick[w]) begin
        pick_index = w[WORD_INDEX_W-1:0];
        pick_word  = live_pending_reg[w*WORD_W+:WORD_W];
      end
      seen = seen || word_any[w];
    end
  end

  // Spread the picked word over the pending bits
  reg [LIVE_W-1:0] word_pick_bits;

  always @(*) begin : p_word_pick_bits
    integer w;
    for (w = 0; w < WORDS; w = w + 1) begin
      word_pick_bits[w*WORD_W+:WORD_W] = {WORD_W{word_pick[w]}};
    end
  end

  // Next check to walk
  wire [WORD_W-1:0] word_low = word_reg & (~word_reg + 1'b1);
  wire [WORD_W-1:0] word_rest = word_reg & ~word_low;
  wire [BOL_MAX_ADJ-1:0] list_low = list_pending_reg & (~list_pending_reg + 1'b1);
  reg [WORD_BIT_W-1:0] word_bit;
  reg [BOL_CHECK_W-1:0] list_check;

  always @(*) begin : p_next_check
    integer i;
    word_bit   = {WORD_BIT_W{1'b0}};
    list_check = {BOL_CHECK_W{1'b0}};
    for (i = 0; i < WORD_W; i = i + 1) begin
      if (word_low[i]) begin
        word_bit = word_bit | i[WORD_BIT_W-1:0];
      end
    end
    for (i = 0; i < BOL_MAX_ADJ; i = i + 1) begin
      if (list_low[i]) begin
        list_check = list_check | walk_checks_reg[i*BOL_CHECK_W+:BOL_CHECK_W];
      end
    end
  end

  wire [BOL_CHECK_W-1:0] word_check;

  generate
    if (WORDS > 1) begin : g_word_check
      assign word_check = {
        {(BOL_CHECK_W - WORD_INDEX_W - WORD_BIT_W) {1'b0}}, word_index_reg, word_bit
      };
    end else begin : g_bit_check
      assign word_check = {{(BOL_CHECK_W - WORD_BIT_W) {1'b0}}, word_bit};
    end
  endgenerate

  wire check_ready = first_reg ? |word_reg : |list_pending_reg;
  wire [BOL_CHECK_W-1:0] next_check = first_reg ? word_check : list_check;

  // Fetch entries while at most one waits for the probes
  // The count leaves out the active entry's finish, which comes late in
  // the cycle, at the cost of a bubble after a one-group entry.
  reg fetch_reg;
  reg held_valid_reg;
  reg active_valid_reg;
  wire walking = epoch_active_reg && !sweep_reg;
  wire entries_busy = fetch_reg && (held_valid_reg || active_valid_reg) ||
      held_valid_reg && active_valid_reg;
  wire fetch = walking && check_ready && !entries_busy;

  // Advance the check source
  wire word_refill = first_reg && (word_reg == {WORD_W{1'b0}} || fetch && word_rest == {WORD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      list_pending_reg <= {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= {LIVE_W{1'b0}};
      word_reg <= {WORD_W{1'b0}};
      word_index_reg <= {WORD_INDEX_W{1'b0}};
    end else if (epoch_start) begin
      list_pending_reg <= epoch_first ? {BOL_MAX_ADJ{1'b0}} : changed_valid ? changed_keep :
          changed_seen_reg ? changed_keep_reg : {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= epoch_first ? live_kept : {LIVE_W{1'b0}};
      word_reg <= {WORD_W{1'b0}};
      word_index_reg <= {WORD_INDEX_W{1'b0}};
    end else if (!walking || set_full) begin
      list_pending_reg <= {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= {LIVE_W{1'b0}};
      word_reg <= {WORD_W{1'b0}};
    end else begin
      if (fetch && !first_reg) begin
        list_pending_reg <= list_pending_reg & ~list_low;
      end
      if (word_refill) begin
        word_reg <= pick_word;
        word_index_reg <= pick_index;
        live_pending_reg <= live_pending_reg & ~word_pick_bits;
      end else if (fetch) begin
        word_reg <= word_rest;
      end
    end
  end

  // Unpack a fetched entry
  // A slot past the count, or naming a generator outside the lane, is
  // dropped here. An entry count above the slot count reads every slot.
  wire [BOL_CHECK_GENS_W-1:0] fetched_count = c2g_rd_data[BOL_CHECK_GENS_W-1:0];
  reg [SLOTS-1:0] fetched_keep;

  always @(*) begin : p_fetched
    integer k;
    reg [BOL_GEN_W-1:0] gen;
    for (k = 0; k < SLOTS; k = k + 1) begin
      gen = c2g_rd_data[BOL_C2G_GEN_LSB+k*BOL_GEN_W+:BOL_GEN_W];
      fetched_keep[k] = k < fetched_count && {1'b0, gen} < gen_limit;
    end
  end

  wire [SLOTS*BOL_GEN_W-1:0] fetched_gens = c2g_rd_data[BOL_C2G_GEN_LSB+:SLOTS*BOL_GEN_W];

  // Entry under probe and one held behind it
  reg [SLOTS*BOL_GEN_W-1:0] held_gens_reg;
  reg [SLOTS-1:0] held_keep_reg;
  reg [SLOTS*BOL_GEN_W-1:0] active_gens_reg;
  reg [SLOTS-1:0] active_pending_reg;
  reg [GROUPS-1:0] group_reg;

  // Probe one group of the active entry, or one sweep group
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  wire queue_room = queue_count_reg != QUEUE_FULL;
  reg [BOL_NG_W-1:0] sweep_base_reg;
  reg [PROBES-1:0] group_pending;
  reg [PROBES-1:0] sweep_lanes;

  always @(*) begin : p_probe_lanes
    integer p;
    integer g;
    reg [BOL_GEN_W-1:0] gen;
    reg [BOL_NG_W-1:0] sweep_gen;
    group_pending = {PROBES{1'b0}};
    for (p = 0; p < PROBES; p = p + 1) begin
      gen = {BOL_GEN_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_reg[g]) begin
          group_pending[p] = active_pending_reg[g*PROBES+p];
          gen = gen | active_gens_reg[(g*PROBES+p)*BOL_GEN_W+:BOL_GEN_W];
        end
      end
      sweep_gen = {sweep_base_reg[BOL_NG_W-1:PROBE_W], p[PROBE_W-1:0]};
      sweep_lanes[p] = sweep_gen < gen_limit;
      if (sweep_reg) begin
        gen = sweep_gen[BOL_GEN_W-1:0];
      end
      probe_gen[p*BOL_GEN_W+:BOL_GEN_W]  = gen;
      probe_first[p*BUCKET_W+:BUCKET_W]  = hash_first(gen);
      probe_second[p*BUCKET_W+:BUCKET_W] = hash_second(gen);
    end
  end

  wire sweeping = epoch_active_reg && sweep_reg && sweep_base_reg < gen_limit;
  wire probing = epoch_active_reg && queue_room && (sweep_reg || active_valid_reg);
  assign probe_insert = !sweep_reg;
  assign probe_valid  = {PROBES{probing}} & (sweep_reg ? sweep_lanes : group_pending);

  // Step through the entry's groups as their probes finish
  wire [PROBES-1:0] lanes_left = group_pending & probe_retry;
  wire group_finished = probing && !sweep_reg && lanes_left == {PROBES{1'b0}};
  reg [SLOTS-1:0] pending_after;

  always @(*) begin : p_pending_after
    integer g;
    pending_after = active_pending_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (group_reg[g] && probing) begin
        pending_after[g*PROBES+:PROBES] = lanes_left;
      end
    end
  end

  // Next group with a slot left, one-hot
  wire [GROUPS-1:0] group_left;
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group_left
      assign group_left[group] = |pending_after[group*PROBES+:PROBES];
    end
  endgenerate
  wire [GROUPS-1:0] group_next = group_left & (~group_left + 1'b1);
  wire active_finish = active_valid_reg && group_left == {GROUPS{1'b0}};

  // Group of a newly loaded entry
  wire [GROUPS-1:0] fetched_left;
  wire [GROUPS-1:0] held_left;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_load_left
      assign fetched_left[group] = |fetched_keep[group*PROBES+:PROBES];
      assign held_left[group] = |held_keep_reg[group*PROBES+:PROBES];
    end
  endgenerate
  wire [GROUPS-1:0] fetched_first = fetched_left & (~fetched_left + 1'b1);
  wire [GROUPS-1:0] held_first = held_left & (~held_left + 1'b1);

  // Move entries forward
  wire active_free = !active_valid_reg || active_finish;
  wire load_held = active_free && held_valid_reg;
  wire load_fetched = active_free && !held_valid_reg && fetch_reg;
  wire hold_fetched = fetch_reg && !load_fetched;
  wire walk_stop = !walking || set_full;

  always @(posedge clk) begin
    if (!rst_n || restart || walk_stop) begin
      fetch_reg <= 1'b0;
      held_valid_reg <= 1'b0;
      active_valid_reg <= 1'b0;
    end else begin
      fetch_reg <= fetch;
      held_valid_reg <= hold_fetched || held_valid_reg && !load_held;
      active_valid_reg <= !active_free || load_held || load_fetched;
    end
  end

  always @(posedge clk) begin
    if (hold_fetched) begin
      held_gens_reg <= fetched_gens;
      held_keep_reg <= fetched_keep;
    end
    if (load_held) begin
      active_gens_reg <= held_gens_reg;
      active_pending_reg <= held_keep_reg;
      group_reg <= held_first;
    end else if (load_fetched) begin
      active_gens_reg <= fetched_gens;
      active_pending_reg <= fetched_keep;
      group_reg <= fetched_first;
    end else begin
      active_pending_reg <= pending_after;
      if (group_finished) begin
        group_reg <= group_next;
      end
    end
  end

  // Sweep every generator after an overflow
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      sweep_reg <= 1'b0;
      sweep_base_reg <= {BOL_NG_W{1'b0}};
    end else if (walking && set_full) begin
      sweep_reg <= 1'b1;
      sweep_base_reg <= {BOL_NG_W{1'b0}};
    end else if (sweeping && queue_room) begin
      sweep_base_reg <= sweep_base_reg + PROBES[BOL_NG_W-1:0];
    end
  end

  // Queue the new generators of this cycle
  // The walk queues what it added to the set, and the sweep what it did
  // not find there.
  wire [PROBES-1:0] queue_lanes = sweep_reg ? probe_valid & ~probe_hit : probe_added;
  wire queue_push = |queue_lanes;

  reg [QUEUE_PTR_W-1:0] head_reg;
  reg [QUEUE_PTR_W-1:0] tail_reg;
  wire [QUEUE_PTR_W-1:0] head_second = head_reg + 1'b1;
  wire push_accept = queue_push && probing;
  wire [QUEUE_DEPTH*PROBES-1:0] slot_lanes;
  wire [QUEUE_DEPTH*PROBES*BOL_GEN_W-1:0] slot_gen;

  // Queue slots, each a vector of one probe cycle
  // A slot's lanes are read only while the queue count covers it, so they
  // need no reset.
  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_queue_slot
      reg [PROBES-1:0] lanes_reg;
      reg [PROBES*BOL_GEN_W-1:0] gen_reg;

      always @(posedge clk) begin
        if (push_accept && tail_reg == slot) begin
          lanes_reg <= queue_lanes;
          gen_reg   <= probe_gen;
        end
      end

      assign slot_lanes[slot*PROBES+:PROBES] = lanes_reg;
      assign slot_gen[slot*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W] = gen_reg;
    end
  endgenerate

  // Read the two oldest vectors of the queue
  reg [PROBES-1:0] queue_first_lanes;
  reg [PROBES-1:0] queue_second_lanes;
  reg [PROBES*BOL_GEN_W-1:0] queue_first_gen;
  reg [PROBES*BOL_GEN_W-1:0] queue_second_gen;
  wire queue_one = queue_count_reg != {QUEUE_COUNT_W{1'b0}};
  wire queue_two = queue_count_reg > COUNT_ONE;

  always @(*) begin : p_queue_read
    integer q;
    reg first_hit;
    reg second_hit;
    queue_first_lanes = {PROBES{1'b0}};
    queue_second_lanes = {PROBES{1'b0}};
    queue_first_gen = {PROBES * BOL_GEN_W{1'b0}};
    queue_second_gen = {PROBES * BOL_GEN_W{1'b0}};
    for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
      first_hit = head_reg == q[QUEUE_PTR_W-1:0];
      second_hit = head_second == q[QUEUE_PTR_W-1:0];
      queue_first_lanes = queue_first_lanes | ({PROBES{first_hit}} & slot_lanes[q*PROBES+:PROBES]);
      queue_second_lanes = queue_second_lanes |
          ({PROBES{second_hit}} & slot_lanes[q*PROBES+:PROBES]);
      queue_first_gen = queue_first_gen | ({PROBES * BOL_GEN_W{first_hit}} &
          slot_gen[q*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W]);
      queue_second_gen = queue_second_gen | ({PROBES * BOL_GEN_W{second_hit}} &
          slot_gen[q*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W]);
    end
  end

  // Dispatch window: the head vector and the one behind it, off the queue
  // The window also holds whether each pair of its elements shares a bank,
  // so the pick starts from flops and does no queue read or bank compare.
  reg [WINDOW-1:0] window_valid_reg;
  reg [WINDOW*BOL_GEN_W-1:0] window_gen_reg;
  reg [PAIRS-1:0] window_same_reg;
  reg [WINDOW-1:0] take;
  wire [WINDOW-1:0] window_kept = window_valid_reg & ~take;
  wire head_left = |window_valid_reg[PROBES-1:0];
  wire second_left = |window_valid_reg[WINDOW-1:PROBES];

  // Refill the empty halves of the window
  // Emptiness is read from the flops rather than from this cycle's pick, so
  // a vector leaves the window in the cycle after its last element goes.
  reg [PROBES-1:0] head_next_valid;
  reg [PROBES-1:0] second_next_valid;
  reg [PROBES*BOL_GEN_W-1:0] head_next_gen;
  reg [PROBES*BOL_GEN_W-1:0] second_next_gen;
  reg [1:0] queue_pops;

  always @(*) begin : p_window_next
    if (head_left) begin
      head_next_valid = window_kept[PROBES-1:0];
      head_next_gen   = window_gen_reg[PROBES*BOL_GEN_W-1:0];
    end else if (second_left) begin
      head_next_valid = window_kept[WINDOW-1:PROBES];
      head_next_gen   = window_gen_reg[WINDOW*BOL_GEN_W-1:PROBES*BOL_GEN_W];
    end else begin
      head_next_valid = queue_first_lanes & {PROBES{queue_one}};
      head_next_gen   = queue_first_gen;
    end
    if (head_left && second_left) begin
      second_next_valid = window_kept[WINDOW-1:PROBES];
      second_next_gen   = window_gen_reg[WINDOW*BOL_GEN_W-1:PROBES*BOL_GEN_W];
      queue_pops        = 2'd0;
    end else if (head_left || second_left) begin
      second_next_valid = queue_first_lanes & {PROBES{queue_one}};
      second_next_gen   = queue_first_gen;
      queue_pops        = {1'b0, queue_one};
    end else begin
      second_next_valid = queue_second_lanes & {PROBES{queue_two}};
      second_next_gen   = queue_second_gen;
      queue_pops        = queue_two ? 2'd2 : {1'b0, queue_one};
    end
  end

  // Compare the banks of the next window
  wire [WINDOW*BOL_GEN_W-1:0] window_next_gen = {second_next_gen, head_next_gen};
  reg [PAIRS-1:0] window_next_same;

  always @(*) begin : p_window_same
    integer i;
    integer j;
    for (i = 1; i < WINDOW; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        window_next_same[i*(i-1)/2+j] = adj_bank(window_next_gen[i*BOL_GEN_W+:BOL_GEN_W]) ==
            adj_bank(window_next_gen[j*BOL_GEN_W+:BOL_GEN_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      window_valid_reg <= {WINDOW{1'b0}};
    end else begin
      window_valid_reg <= {second_next_valid, head_next_valid};
    end
  end

  always @(posedge clk) begin
    window_gen_reg  <= window_next_gen;
    window_same_reg <= window_next_same;
  end

  // Pick up to one generator per engine from distinct banks
  // An element is eligible when no earlier valid element shares its bank,
  // so the first NUM_ENGINES eligible elements never collide. The eligible
  // elements ahead of each one are counted by a parallel prefix of
  // thermometer codes that saturate at NUM_ENGINES, because a binary count
  // over the window did not fit in the cycle.
  wire request_free = !adj_hold;
  reg [WINDOW-1:0] eligible;
  reg [WINDOW*NUM_ENGINES-1:0] ahead;
  reg [NUM_ENGINES-1:0] pick_valid;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] pick_gen;

  // Sum of two saturating counts, bit k set for a count above k
  function [NUM_ENGINES-1:0] count_join;
    input [NUM_ENGINES-1:0] low;
    input [NUM_ENGINES-1:0] high;
    integer k;
    integer m;
    begin
      for (k = 0; k < NUM_ENGINES; k = k + 1) begin
        count_join[k] = low[k] | high[k];
        for (m = 0; m < k; m = m + 1) begin
          count_join[k] = count_join[k] | low[m] & high[k-1-m];
        end
      end
    end
  endfunction

  always @(*) begin : p_eligible
    integer i;
    integer j;
    eligible[0] = window_valid_reg[0];
    for (i = 1; i < WINDOW; i = i + 1) begin
      eligible[i] = window_valid_reg[i];
      for (j = 0; j < i; j = j + 1) begin
        if (window_valid_reg[j] && window_same_reg[i*(i-1)/2+j]) begin
          eligible[i] = 1'b0;
        end
      end
    end
  end

  always @(*) begin : p_rank
    integer i;
    integer span;
    reg [WINDOW*NUM_ENGINES-1:0] scan;
    reg [WINDOW*NUM_ENGINES-1:0] scan_next;
    scan = {WINDOW * NUM_ENGINES{1'b0}};
    for (i = 0; i < WINDOW; i = i + 1) begin
      scan[i*NUM_ENGINES] = eligible[i];
    end
    for (span = 1; span < WINDOW; span = span * 2) begin
      scan_next = scan;
      for (i = span; i < WINDOW; i = i + 1) begin
        scan_next[i*NUM_ENGINES+:NUM_ENGINES] =
            count_join(scan[(i-span)*NUM_ENGINES+:NUM_ENGINES], scan[i*NUM_ENGINES+:NUM_ENGINES]);
      end
      scan = scan_next;
    end
    ahead = {scan[(WINDOW-1)*NUM_ENGINES-1:0], {NUM_ENGINES{1'b0}}};
  end

  always @(*) begin : p_dispatch_pick
    integer i;
    integer e;
    reg [NUM_ENGINES:0] at_least;
    reg chosen;
    pick_valid = {NUM_ENGINES{1'b0}};
    pick_gen   = {NUM_ENGINES * BOL_GEN_W{1'b0}};
    for (i = 0; i < WINDOW; i = i + 1) begin
      at_least = {ahead[i*NUM_ENGINES+:NUM_ENGINES], 1'b1};
      take[i]  = eligible[i] && !at_least[NUM_ENGINES] && request_free && epoch_active_reg;
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        chosen = take[i] && at_least[e] && !at_least[e+1];
        pick_valid[e] = pick_valid[e] || chosen;
        pick_gen[e*BOL_GEN_W+:BOL_GEN_W] = pick_gen[e*BOL_GEN_W+:BOL_GEN_W] |
            ({BOL_GEN_W{chosen}} & window_gen_reg[i*BOL_GEN_W+:BOL_GEN_W]);
      end
    end
  end

  // Move the queue pointers
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      head_reg <= {QUEUE_PTR_W{1'b0}};
      tail_reg <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (push_accept) begin
        tail_reg <= tail_reg + 1'b1;
      end
      head_reg <= head_reg + (queue_pops[1] ? PTR_TWO : {{(QUEUE_PTR_W - 1) {1'b0}}, queue_pops[0]});
      queue_count_reg <= queue_count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, push_accept} -
          {{(QUEUE_COUNT_W - 2) {1'b0}}, queue_pops};
    end
  end

  // Adjacency reads, registered, held while another reader owns the banks
  reg [NUM_ENGINES-1:0] request_valid_reg;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] request_gen_reg;
  reg [NUM_ENGINES-1:0] disp_valid_reg;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen_reg;
  wire [NUM_ENGINES-1:0] issue = request_valid_reg & {NUM_ENGINES{request_free && !abort}};

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      request_valid_reg <= {NUM_ENGINES{1'b0}};
    end else if (request_free) begin
      request_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (request_free) begin
      request_gen_reg <= pick_gen;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      disp_valid_reg <= {NUM_ENGINES{1'b0}};
    end else begin
      disp_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    disp_gen_reg <= request_gen_reg;
  end

  // Finish when nothing is left to probe, queue or read
  wire walk_idle = !check_ready && !fetch_reg && !held_valid_reg && !active_valid_reg &&
      !(first_reg && |live_pending_reg);
  wire finish = epoch_active_reg && !epoch_start && (sweep_reg ? !sweeping : walk_idle) &&
      queue_count_reg == {QUEUE_COUNT_W{1'b0}} && window_valid_reg == {WINDOW{1'b0}} &&
      request_valid_reg == {NUM_ENGINES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      epoch_active_reg <= 1'b0;
      first_reg <= 1'b0;
    end else if (epoch_start) begin
      epoch_active_reg <= 1'b1;
      first_reg <= epoch_first;
    end else if (finish) begin
      epoch_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      done_reg <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      done_reg <= finish;
      overflow_reg <= walking && set_full;
    end
  end

  // Hash set
  bol_hash_set #(
      .PROBES (PROBES),
      .INDEX_W(SET_INDEX_W)
  ) u_hash_set (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (restart),
      .probe_insert(probe_insert),
      .probe_valid (probe_valid),
      .probe_gen   (probe_gen),
      .probe_first (probe_first),
      .probe_second(probe_second),
      .probe_hit   (probe_hit),
      .probe_added (probe_added),
      .probe_retry (probe_retry),
      .probe_full  (probe_full),
      .empty       (set_empty)
  );

  assign c2g_rd_en = fetch;
  assign c2g_rd_index = next_check;
  assign adj_rd_en = issue;
  assign adj_rd_index = request_gen_reg;
  assign disp_valid = disp_valid_reg;
  assign disp_gen = disp_gen_reg;
  assign busy = epoch_active_reg;
  assign done = done_reg;
  assign overflow = overflow_reg;

endmodule
