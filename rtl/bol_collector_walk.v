// Collector check walk and sweep

module bol_collector_walk (
    clk,
    rst_n,
    num_gens,
    num_checks,
    epoch_start,
    epoch_first,
    abort,
    epoch_active,
    live,
    changed_valid,
    changed_checks,
    changed_mask,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    probe_insert,
    probe_valid,
    probe_gen,
    probe_first,
    probe_second,
    probe_ready,
    set_full,
    sweep,
    idle
);

  parameter integer MAX_GENS = 1024;
  parameter integer PROBES = 8;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Probe lanes and slot groups of a check-to-generator entry
  localparam integer PROBE_W = (PROBES > 1) ? $clog2(PROBES) : 1;
  localparam integer SLOTS = BOL_MAX_CHECK_GENS;
  localparam integer GROUPS = SLOTS / PROBES;
  localparam integer BUCKET_W = 6;

  // Live syndrome words for the first walk
  localparam integer WORD_W = (MAX_GENS < 32) ? MAX_GENS : 32;
  localparam integer WORD_BIT_W = (WORD_W > 1) ? $clog2(WORD_W) : 1;
  localparam integer WORDS = (MAX_GENS + WORD_W - 1) / WORD_W;
  localparam integer LIVE_W = WORDS * WORD_W;
  localparam integer WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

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
  input wire epoch_active;
  input wire [MAX_GENS-1:0] live;
  input wire changed_valid;
  input wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  input wire [BOL_MAX_ADJ-1:0] changed_mask;
  output wire c2g_rd_en;
  output wire [BOL_CHECK_W-1:0] c2g_rd_index;
  input wire [BOL_C2G_W-1:0] c2g_rd_data;
  output wire probe_insert;
  output wire [PROBES-1:0] probe_valid;
  output reg [PROBES*BOL_GEN_W-1:0] probe_gen;
  output reg [PROBES*BUCKET_W-1:0] probe_first;
  output reg [PROBES*BUCKET_W-1:0] probe_second;
  input wire probe_ready;
  input wire set_full;
  output wire sweep;
  output wire idle;

  // Generator limit of the lane, no larger than the build
  // The limit is registered to keep its compare off the entry load. The
  // geometry changes only between rounds, and the walk first reads the
  // limit two cycles after an epoch starts.
  localparam [BOL_NG_W-1:0] BUILD_GENS = MAX_GENS[BOL_NG_W-1:0];
  reg [BOL_NG_W-1:0] gen_limit_reg;

  always @(posedge clk) begin
    gen_limit_reg <= (num_gens < BUILD_GENS) ? num_gens : BUILD_GENS;
  end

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

  // Walk state
  reg  first_reg;
  reg  sweep_reg;
  wire restart = epoch_start || abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      first_reg <= 1'b0;
    end else if (epoch_start) begin
      first_reg <= epoch_first;
    end
  end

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

  // Mask each word as a whole below the count and by the partial word at it
  always @(*) begin : p_live_kept
    integer w;
    reg below;
    reg at;
    for (w = 0; w < WORDS; w = w + 1) begin
      below = w < checks_word;
      at = w == checks_word;
      live_kept[w*WORD_W+:WORD_W] = live_words[w*WORD_W+:WORD_W] &
          ({WORD_W{below}} | {WORD_W{at}} & partial_word);
    end
  end

  // Set bits of the first epoch, a word at a time
  // Which words still hold a set bit is kept in flops beside the bits, and
  // so is the lowest of those words, so the next word is picked from flops
  // alone.
  reg [LIVE_W-1:0] live_pending_reg;
  reg [WORDS-1:0] word_any_reg;
  reg [WORDS-1:0] word_pick_reg;
  reg [WORDS-1:0] live_word_any;
  reg [WORDS-1:0] live_kept_any;
  reg [WORD_W-1:0] word_reg;
  // A one-word build walks the bit index alone
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_INDEX_W-1:0] word_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_INDEX_W-1:0] pick_index;
  reg [WORD_W-1:0] pick_word;

  // Lowest set bit of a word mask, one-hot
  // A prefix OR over doubling spans keeps the depth at log2(WORDS).
  function [WORDS-1:0] lowest_word;
    input [WORDS-1:0] words;
    integer span;
    reg [WORDS-1:0] below;
    begin
      below = words << 1;
      for (span = 1; span < WORDS; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_word = words & ~below;
    end
  endfunction

  // Select the picked word and its index
  always @(*) begin : p_word_pick
    integer w;
    pick_index = {WORD_INDEX_W{1'b0}};
    pick_word  = {WORD_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      pick_index = pick_index | ({WORD_INDEX_W{word_pick_reg[w]}} & w[WORD_INDEX_W-1:0]);
      pick_word  = pick_word | ({WORD_W{word_pick_reg[w]}} & live_pending_reg[w*WORD_W+:WORD_W]);
    end
  end

  // Reduce each word before the check count selects, which keeps the
  // count's compares off the reductions
  always @(*) begin : p_live_kept_any
    integer w;
    for (w = 0; w < WORDS; w = w + 1) begin
      live_word_any[w] = |live_words[w*WORD_W+:WORD_W];
      live_kept_any[w] = (w < checks_word) ? live_word_any[w] :
          (w == checks_word) && |(live_words[w*WORD_W+:WORD_W] & partial_word);
    end
  end

  // Lowest word of an epoch start and of the words left after a refill
  // The count only clears words at and above the partial word, so the
  // lowest word of the live syndrome is found without it and then masked.
  wire [ WORDS-1:0] start_pick = lowest_word(live_word_any) & live_kept_any;
  wire [ WORDS-1:0] words_left = word_any_reg & ~word_pick_reg;
  wire [ WORDS-1:0] next_pick = lowest_word(words_left);

  // Spread the picked word over the pending bits
  reg  [LIVE_W-1:0] word_pick_bits;

  always @(*) begin : p_word_pick_bits
    integer w;
    for (w = 0; w < WORDS; w = w + 1) begin
      word_pick_bits[w*WORD_W+:WORD_W] = {WORD_W{word_pick_reg[w]}};
    end
  end

  // Next check to walk
  // The lowest set bit of the word is found by a tree of pairwise picks
  // rather than an increment, whose carry chain ran into the RAM address.
  localparam integer TREE_W = 1 << WORD_BIT_W;
  wire [BOL_MAX_ADJ-1:0] list_low = list_pending_reg & (~list_pending_reg + 1'b1);
  reg [WORD_BIT_W-1:0] word_bit;
  reg [WORD_W-1:0] word_low;
  reg [BOL_CHECK_W-1:0] list_check;

  always @(*) begin : p_word_bit
    integer level;
    integer n;
    reg [TREE_W-1:0] any;
    reg [TREE_W*WORD_BIT_W-1:0] index;
    reg [WORD_BIT_W-1:0] level_bit;
    any = {TREE_W{1'b0}};
    index = {TREE_W * WORD_BIT_W{1'b0}};
    any[WORD_W-1:0] = word_reg;

    // Pick the lower half of each pair when it has a set bit
    for (level = 0; level < WORD_BIT_W; level = level + 1) begin
      level_bit = {{(WORD_BIT_W - 1) {1'b0}}, 1'b1} << level;
      for (n = 0; n < (TREE_W >> (level + 1)); n = n + 1) begin
        if (any[2*n]) begin
          index[n*WORD_BIT_W+:WORD_BIT_W] = index[2*n*WORD_BIT_W+:WORD_BIT_W];
        end else begin
          index[n*WORD_BIT_W+:WORD_BIT_W] = index[(2*n+1)*WORD_BIT_W+:WORD_BIT_W] | level_bit;
        end
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    word_bit = index[WORD_BIT_W-1:0];

    // Decode the bit back to a one-hot mask
    for (n = 0; n < WORD_W; n = n + 1) begin
      word_low[n] = any[0] && word_bit == n[WORD_BIT_W-1:0];
    end
  end

  wire [WORD_W-1:0] word_rest = word_reg & ~word_low;

  always @(*) begin : p_next_check
    integer i;
    list_check = {BOL_CHECK_W{1'b0}};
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
  wire walking = epoch_active && !sweep_reg;
  wire entries_busy = fetch_reg && (held_valid_reg || active_valid_reg) ||
      held_valid_reg && active_valid_reg;
  wire fetch = walking && check_ready && !entries_busy;

  // Advance the check source
  wire word_refill = first_reg && (word_reg == {WORD_W{1'b0}} || fetch && word_rest == {WORD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      list_pending_reg <= {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= {LIVE_W{1'b0}};
      word_any_reg <= {WORDS{1'b0}};
      word_pick_reg <= {WORDS{1'b0}};
      word_index_reg <= {WORD_INDEX_W{1'b0}};
    end else if (epoch_start) begin
      list_pending_reg <= epoch_first ? {BOL_MAX_ADJ{1'b0}} : changed_valid ? changed_keep :
          changed_seen_reg ? changed_keep_reg : {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= epoch_first ? live_kept : {LIVE_W{1'b0}};
      word_any_reg <= epoch_first ? live_kept_any : {WORDS{1'b0}};
      word_pick_reg <= epoch_first ? start_pick : {WORDS{1'b0}};
      word_index_reg <= {WORD_INDEX_W{1'b0}};
    end else if (!walking || set_full) begin
      list_pending_reg <= {BOL_MAX_ADJ{1'b0}};
      live_pending_reg <= {LIVE_W{1'b0}};
      word_any_reg <= {WORDS{1'b0}};
      word_pick_reg <= {WORDS{1'b0}};
    end else begin
      if (fetch && !first_reg) begin
        list_pending_reg <= list_pending_reg & ~list_low;
      end
      if (word_refill) begin
        word_index_reg <= pick_index;
        live_pending_reg <= live_pending_reg & ~word_pick_bits;
        word_any_reg <= words_left;
        word_pick_reg <= next_pick;
      end
    end
  end

  // Step through the picked word
  // The word is cleared whenever the walk is stopped, which includes the
  // cycle that starts an epoch, because an epoch starts only on an idle
  // collector. A word left by an abort or a fill is cleared in the next
  // cycle, when the walk has stopped, and nothing reads it before then.
  always @(posedge clk) begin
    if (!rst_n || !walking) begin
      word_reg <= {WORD_W{1'b0}};
    end else if (word_refill) begin
      word_reg <= pick_word;
    end else if (fetch) begin
      word_reg <= word_rest;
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
      fetched_keep[k] = k < fetched_count && {1'b0, gen} < gen_limit_reg;
    end
  end

  wire [SLOTS*BOL_GEN_W-1:0] fetched_gens = c2g_rd_data[BOL_C2G_GEN_LSB+:SLOTS*BOL_GEN_W];

  // Entry under probe and one held behind it
  reg [SLOTS*BOL_GEN_W-1:0] held_gens_reg;
  reg [SLOTS-1:0] held_keep_reg;
  reg [SLOTS*BOL_GEN_W-1:0] active_gens_reg;
  reg [SLOTS*BUCKET_W-1:0] active_first_reg;
  reg [SLOTS*BUCKET_W-1:0] active_second_reg;
  reg [SLOTS-1:0] active_pending_reg;
  reg [GROUPS-1:0] group_reg;

  // Hash every slot of an entry as it becomes active
  // The buckets are kept with the entry, so the probe reads them from flops
  // and the hashes stay off the path into the hash set's rows.
  reg [SLOTS*BUCKET_W-1:0] load_first;
  reg [SLOTS*BUCKET_W-1:0] load_second;

  always @(*) begin : p_load_hash
    integer k;
    reg [BOL_GEN_W-1:0] gen;
    for (k = 0; k < SLOTS; k = k + 1) begin
      gen = held_valid_reg ? held_gens_reg[k*BOL_GEN_W+:BOL_GEN_W] :
          fetched_gens[k*BOL_GEN_W+:BOL_GEN_W];
      load_first[k*BUCKET_W+:BUCKET_W] = hash_first(gen);
      load_second[k*BUCKET_W+:BUCKET_W] = hash_second(gen);
    end
  end

  // Probe one group of the active entry, or one sweep group
  reg [BOL_NG_W-1:0] sweep_base_reg;
  reg [  PROBES-1:0] group_pending;
  reg [  PROBES-1:0] sweep_lanes;

  always @(*) begin : p_probe_lanes
    integer p;
    integer g;
    reg [BOL_GEN_W-1:0] gen;
    reg [BUCKET_W-1:0] first;
    reg [BUCKET_W-1:0] second;
    reg [BOL_NG_W-1:0] sweep_gen;
    group_pending = {PROBES{1'b0}};
    for (p = 0; p < PROBES; p = p + 1) begin
      gen = {BOL_GEN_W{1'b0}};
      first = {BUCKET_W{1'b0}};
      second = {BUCKET_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_reg[g]) begin
          group_pending[p] = active_pending_reg[g*PROBES+p];
          gen = gen | active_gens_reg[(g*PROBES+p)*BOL_GEN_W+:BOL_GEN_W];
          first = first | active_first_reg[(g*PROBES+p)*BUCKET_W+:BUCKET_W];
          second = second | active_second_reg[(g*PROBES+p)*BUCKET_W+:BUCKET_W];
        end
      end
      sweep_gen = {sweep_base_reg[BOL_NG_W-1:PROBE_W], p[PROBE_W-1:0]};
      sweep_lanes[p] = sweep_gen < gen_limit_reg;
      if (sweep_reg) begin
        gen = sweep_gen[BOL_GEN_W-1:0];
        first = hash_first(gen);
        second = hash_second(gen);
      end
      probe_gen[p*BOL_GEN_W+:BOL_GEN_W]  = gen;
      probe_first[p*BUCKET_W+:BUCKET_W]  = first;
      probe_second[p*BUCKET_W+:BUCKET_W] = second;
    end
  end

  wire sweeping = epoch_active && sweep_reg && sweep_base_reg < gen_limit_reg;
  wire probing = epoch_active && (sweep_reg ? sweeping : active_valid_reg);
  assign probe_insert = !sweep_reg;
  assign probe_valid  = {PROBES{probing}} & (sweep_reg ? sweep_lanes : group_pending);

  // Step through the entry's groups as the hash set takes them
  // A group is done once the set takes it, because the set replays a lane
  // that an earlier lane kept out of its bucket. Both outcomes are worked
  // out from flops, and probe_ready, which settles late, only selects one.
  wire group_finished = probing && !sweep_reg && probe_ready;
  reg [SLOTS-1:0] pending_taken;
  reg [SLOTS-1:0] pending_held;

  always @(*) begin : p_pending_after
    integer g;
    pending_taken = active_pending_reg;
    pending_held  = active_pending_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (group_reg[g] && probing) begin
        pending_taken[g*PROBES+:PROBES] = {PROBES{1'b0}};
        pending_held[g*PROBES+:PROBES]  = group_pending;
      end
    end
  end

  wire [ SLOTS-1:0] pending_after = probe_ready ? pending_taken : pending_held;

  // Next group with a slot left, one-hot
  wire [GROUPS-1:0] groups_left_taken;
  wire [GROUPS-1:0] groups_left_held;
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group_left
      assign groups_left_taken[group] = |pending_taken[group*PROBES+:PROBES];
      assign groups_left_held[group]  = |pending_held[group*PROBES+:PROBES];
    end
  endgenerate
  wire [GROUPS-1:0] group_next = groups_left_taken & (~groups_left_taken + 1'b1);
  wire taken_finish = active_valid_reg && groups_left_taken == {GROUPS{1'b0}};
  wire held_finish = active_valid_reg && groups_left_held == {GROUPS{1'b0}};
  wire active_finish = probe_ready ? taken_finish : held_finish;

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
    if (load_held || load_fetched) begin
      active_first_reg  <= load_first;
      active_second_reg <= load_second;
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
    end else if (sweeping && probe_ready) begin
      sweep_base_reg <= sweep_base_reg + PROBES[BOL_NG_W-1:0];
    end
  end

  // Idle once nothing is left to fetch or probe
  wire walk_idle = !check_ready && !fetch_reg && !held_valid_reg && !active_valid_reg &&
      !(first_reg && |word_any_reg);

  assign c2g_rd_en = fetch;
  assign c2g_rd_index = next_check;
  assign sweep = sweep_reg;
  assign idle = sweep_reg ? !sweeping : walk_idle;

endmodule
