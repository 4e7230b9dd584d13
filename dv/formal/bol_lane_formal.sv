// Lane proof harness

module bol_lane_formal #(
    parameter integer MAX_QUBITS = 6,
    parameter integer MAX_GENS = 4,
    parameter integer NUM_ENGINES = 1,
    parameter integer CODE_WEIGHT = 4,
    parameter integer FIXED_CODE = 1,
    parameter integer ONE_ROUND = 0,
    parameter integer GUIDE_COMMITS = 0,
    parameter integer ONE_SET_EVENT = 0,
    parameter integer ONE_ROOM_STRETCH = 0,
    parameter integer FULL_ROOM = 0,
    parameter integer SET_TAKES_ALL = 0,
    parameter integer WINDOW = 1
) (
    input logic clk,
    input logic round_start,
    input logic [1:0] round_kind,
    input logic [15:0] round_number,
    input logic [74:0] round_params,
    input logic [15:0] round_elapsed,
    input logic [MAX_GENS-1:0] round_syndrome,
    input logic [5:0] cor_room,
    input logic frame_clear,
    input logic tbl_wr_valid,
    input logic [1:0] tbl_wr_table,
    input logic [10:0] tbl_wr_index,
    input logic [511:0] tbl_wr_word,
    input logic tbl_clear,
    input logic [11:0] num_qubits_choice,
    input logic [10:0] num_gens_choice,
    input logic [10:0] num_checks_choice,
    input logic [MAX_GENS*4-1:0] code_weight_choice,
    input logic [MAX_GENS*CODE_WEIGHT*$clog2(MAX_QUBITS)-1:0] code_support_choice,
    input logic [MAX_GENS*MAX_QUBITS-1:0] code_checks_choice
);

  `include "bol_defs.vh"
  `include "bol_rank_table.vh"
  `include "bol_rank_inverse.vh"

  localparam integer QubitW = $clog2(MAX_QUBITS);
  localparam integer GenIndexW = $clog2(MAX_GENS);
  localparam integer AdjRowW = (MAX_GENS > BOL_ADJ_BANKS) ? $clog2(MAX_GENS / BOL_ADJ_BANKS) : 1;

  // First cycle, in which the lane is in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Code under proof
  // With FIXED_CODE set, the proof runs on the fixed code below. Otherwise
  // the code is taken from free inputs in the first cycle and held, so the
  // proof covers every code of 1 to MAX_QUBITS qubits, 1 to MAX_GENS
  // generators and checks, and generator weight 1 to CODE_WEIGHT.
  logic [BOL_NQ_W-1:0] num_qubits;
  logic [BOL_NG_W-1:0] num_gens;
  logic [BOL_NG_W-1:0] num_checks;
  logic [MAX_GENS*BOL_WEIGHT_W-1:0] code_weight;
  logic [MAX_GENS*CODE_WEIGHT*QubitW-1:0] code_support;
  logic [MAX_GENS*MAX_QUBITS-1:0] code_checks;
  logic [BOL_NQ_W-1:0] num_qubits_reg;
  logic [BOL_NG_W-1:0] num_gens_reg;
  logic [BOL_NG_W-1:0] num_checks_reg;
  logic [MAX_GENS*BOL_WEIGHT_W-1:0] code_weight_reg;
  logic [MAX_GENS*CODE_WEIGHT*QubitW-1:0] code_support_reg;
  logic [MAX_GENS*MAX_QUBITS-1:0] code_checks_reg;

  // Fixed code, a CSS code of six qubits and one logical qubit
  // Its three X generators of weight 4 sum to zero. The Z checks are
  // {1,3}, {2,4}, {0,1,3,5} and {0,5}, of which the third is the sum of the
  // first and last. Only an all-ones live syndrome leads to a third
  // selection after two commits.
  localparam integer FixedQubits = 6;
  localparam integer FixedGens = 3;
  localparam integer FixedChecks = 4;
  localparam int FixedSupport[FixedGens][4] = '{'{0, 2, 4, 5}, '{0, 1, 3, 5}, '{1, 2, 3, 4}};
  localparam logic [FixedQubits-1:0] FixedRows[FixedChecks] = '{
      6'b001010,
      6'b010100,
      6'b101011,
      6'b100001
  };

  logic [MAX_GENS*BOL_WEIGHT_W-1:0] fixed_weight;
  logic [MAX_GENS*CODE_WEIGHT*QubitW-1:0] fixed_support;
  logic [MAX_GENS*MAX_QUBITS-1:0] fixed_checks;

  // Unused generator rows get a legal weight-4 support
  always_comb begin
    fixed_weight  = '0;
    fixed_support = '0;
    fixed_checks  = '0;
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      fixed_weight[gen*BOL_WEIGHT_W+:BOL_WEIGHT_W] = BOL_WEIGHT_W'(CODE_WEIGHT);
      for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
        fixed_support[(gen*CODE_WEIGHT+slot)*QubitW+:QubitW] = gen < FixedGens ?
            QubitW'(FixedSupport[gen][slot]) : QubitW'(slot);
      end
    end
    for (int check = 0; check < FixedChecks; check++) begin
      fixed_checks[check*MAX_QUBITS+:FixedQubits] = FixedRows[check];
    end
  end

  if (FIXED_CODE != 0) begin : g_fixed_code
    assign num_qubits = BOL_NQ_W'(FixedQubits);
    assign num_gens = BOL_NG_W'(FixedGens);
    assign num_checks = BOL_NG_W'(FixedChecks);
    assign code_weight = fixed_weight;
    assign code_support = fixed_support;
    assign code_checks = fixed_checks;
  end else begin : g_free_code
    assign num_qubits = first_cycle ? num_qubits_choice : num_qubits_reg;
    assign num_gens = first_cycle ? num_gens_choice : num_gens_reg;
    assign num_checks = first_cycle ? num_checks_choice : num_checks_reg;
    assign code_weight = first_cycle ? code_weight_choice : code_weight_reg;
    assign code_support = first_cycle ? code_support_choice : code_support_reg;
    assign code_checks = first_cycle ? code_checks_choice : code_checks_reg;
  end

  always_ff @(posedge clk) begin
    num_qubits_reg   <= num_qubits;
    num_gens_reg     <= num_gens;
    num_checks_reg   <= num_checks;
    code_weight_reg  <= code_weight;
    code_support_reg <= code_support;
    code_checks_reg  <= code_checks;
  end

  function automatic logic [QubitW-1:0] support_qubit(input integer gen, input integer slot);
    support_qubit = code_support[(gen*CODE_WEIGHT+slot)*QubitW+:QubitW];
  endfunction

  function automatic logic [BOL_WEIGHT_W-1:0] gen_weight(input integer gen);
    gen_weight = code_weight[gen*BOL_WEIGHT_W+:BOL_WEIGHT_W];
  endfunction

  // Check rows, cut to the geometry
  logic [MAX_QUBITS-1:0] check_row[MAX_GENS];

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      for (int qubit = 0; qubit < MAX_QUBITS; qubit++) begin
        check_row[check][qubit] = code_checks[check*MAX_QUBITS+qubit] &&
            check < int'(num_checks) && qubit < int'(num_qubits);
      end
    end
  end

  // Keep the code within the build
  always_comb begin
    geometry_fits :
    assume (num_qubits >= 1 && num_qubits <= MAX_QUBITS &&
        num_gens >= 1 && num_gens <= MAX_GENS && num_checks >= 1 && num_checks <= MAX_GENS);
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      assume (gen_weight(gen) >= 1 && gen_weight(gen) <= CODE_WEIGHT);
      for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
        if (slot < int'(gen_weight(gen))) begin
          assume (support_qubit(gen, slot) < num_qubits);
          for (int other = 0; other < slot; other++) begin
            assume (support_qubit(gen, other) != support_qubit(gen, slot));
          end
        end
      end
    end
  end

  // Adjacency of generators and checks
  logic [MAX_GENS-1:0] adjacent[MAX_GENS];

  always_comb begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      for (int check = 0; check < MAX_GENS; check++) begin
        adjacent[gen][check] = 1'b0;
        for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
          if (slot < int'(gen_weight(
                  gen
              )) && check_row[check][support_qubit(
                  gen, slot
              )] && gen < int'(num_gens)) begin
            adjacent[gen][check] = 1'b1;
          end
        end
      end
    end
  end

  // Assemble the generator entries
  // Adjacent checks are listed in ascending order, as the loader requires.
  // Each check goes to the slot given by the adjacent checks below it, so
  // every slot has a fixed position and the model needs no index multiply.
  logic [BOL_ENTRY_W-1:0] gen_entry[MAX_GENS];

  always_comb begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      logic [BOL_ADJ_COUNT_W-1:0] below[MAX_GENS+1];
      logic [BOL_MASK_W-1:0] mask;
      gen_entry[gen] = '0;
      below[0] = '0;
      for (int check = 0; check < MAX_GENS; check++) begin
        below[check+1] = below[check] + BOL_ADJ_COUNT_W'(adjacent[gen][check]);
      end
      if (gen < int'(num_gens)) begin
        gen_entry[gen][0+:BOL_WEIGHT_W] = gen_weight(gen);
        for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
          if (slot < int'(gen_weight(gen))) begin
            gen_entry[gen][BOL_GEN_QUBIT_LSB+slot*BOL_QUBIT_W+:BOL_QUBIT_W] =
                BOL_QUBIT_W'(support_qubit(gen, slot));
          end
        end
        for (int check = 0; check < MAX_GENS; check++) begin
          mask = '0;
          for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
            mask[slot] = slot < int'(gen_weight(gen)) && check_row[check][support_qubit(gen, slot)];
          end
          for (int slot = 0; slot <= check && slot < BOL_MAX_ADJ; slot++) begin
            if (adjacent[gen][check] && below[check] == BOL_ADJ_COUNT_W'(slot)) begin
              gen_entry[gen][BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_ADJ_SLOT_W] = {
                mask, BOL_CHECK_W'(check)
              };
            end
          end
        end
        gen_entry[gen][BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] = below[MAX_GENS];
      end
    end
  end

  // Check-to-generator entries, the transpose of the adjacency
  logic [BOL_C2G_W-1:0] check_entry[MAX_GENS];

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      logic [BOL_CHECK_GENS_W-1:0] below[MAX_GENS+1];
      check_entry[check] = '0;
      below[0] = '0;
      for (int gen = 0; gen < MAX_GENS; gen++) begin
        below[gen+1] = below[gen] + BOL_CHECK_GENS_W'(adjacent[gen][check]);
      end
      if (check < int'(num_checks)) begin
        for (int gen = 0; gen < MAX_GENS; gen++) begin
          for (int slot = 0; slot <= gen && slot < BOL_MAX_CHECK_GENS; slot++) begin
            if (adjacent[gen][check] && below[gen] == BOL_CHECK_GENS_W'(slot)) begin
              check_entry[check][BOL_C2G_GEN_LSB+slot*BOL_GEN_W+:BOL_GEN_W] = BOL_GEN_W'(gen);
            end
          end
        end
        check_entry[check][0+:BOL_CHECK_GENS_W] = below[MAX_GENS];
      end
    end
  end

  // Table write data, cut to the bits that the code can set
  // The write port is held idle, so these ties change no trace. Synthesis
  // folds every table bit that the port cannot set into a constant zero,
  // which removes the engine's logic for unused slots and subsets. A tie
  // that contradicted the preloaded code would leave no trace, and the
  // cover task would then reach nothing.
  localparam integer WeightBitsW = $clog2(CODE_WEIGHT + 1);
  localparam integer CountBitsW = $clog2(MAX_GENS + 1);

  function automatic logic [BOL_ENTRY_W-1:0] entry_bits_used();
    logic [BOL_ENTRY_W-1:0] used = '0;
    for (int bit_index = 0; bit_index < WeightBitsW; bit_index++) begin
      used[bit_index] = 1'b1;
    end
    for (int bit_index = 0; bit_index < CountBitsW; bit_index++) begin
      used[BOL_ADJ_COUNT_LSB+bit_index] = 1'b1;
      used[bit_index] = 1'b1;
    end
    for (int slot = 0; slot < MAX_GENS && slot < BOL_MAX_ADJ; slot++) begin
      for (int bit_index = 0; bit_index < GenIndexW; bit_index++) begin
        used[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+bit_index] = 1'b1;
        used[BOL_C2G_GEN_LSB+slot*BOL_GEN_W+bit_index] = 1'b1;
      end
      for (int bit_index = 0; bit_index < CODE_WEIGHT; bit_index++) begin
        used[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+BOL_CHECK_W+bit_index] = 1'b1;
      end
    end
    for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
      for (int bit_index = 0; bit_index < QubitW; bit_index++) begin
        used[BOL_GEN_QUBIT_LSB+slot*BOL_QUBIT_W+bit_index] = 1'b1;
      end
    end
    return used;
  endfunction

  localparam logic [BOL_ENTRY_W-1:0] EntryBitsUsed = entry_bits_used();

  // Bits set in any entry of the fixed code
  logic [BOL_ENTRY_W-1:0] entry_bits_set;

  always_comb begin
    entry_bits_set = '0;
    for (int row = 0; row < MAX_GENS; row++) begin
      entry_bits_set = entry_bits_set | gen_entry[row] | BOL_ENTRY_W'(check_entry[row]);
    end
  end

  wire [BOL_ENTRY_W-1:0] write_bits = FIXED_CODE != 0 ? entry_bits_set : EntryBitsUsed;

  // Lane under proof
  logic idle;
  logic tbl_clear_busy;
  logic cor_push;
  logic [BOL_AXIS_W-1:0] cor_beat;
  logic [1:0] cor_kind;
  logic ev_deadline_stop;
  logic [MAX_QUBITS-1:0] frame_bits;
  logic [MAX_GENS-1:0] frame_syndrome_bits;

  bol_lane #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_lane (
      .clk                 (clk),
      .rst_n               (!first_cycle),
      .num_qubits          (num_qubits),
      .num_gens            (num_gens),
      .num_checks          (num_checks),
      .tbl_wr_valid        (tbl_wr_valid),
      .tbl_wr_table        (tbl_wr_table),
      .tbl_wr_index        (tbl_wr_index),
      .tbl_wr_data         (tbl_wr_word[BOL_ENTRY_W-1:0] & write_bits),
      .tbl_clear           (tbl_clear),
      .tbl_clear_busy      (tbl_clear_busy),
      .frame_clear         (frame_clear),
      .round_start         (round_start),
      .round_kind          (round_kind),
      .round_window        (WINDOW == 2),
      .round_number        (round_number),
      .round_params        (round_params),
      .round_elapsed       (round_elapsed),
      .round_syndrome      (round_syndrome),
      .idle                (idle),
      .cor_push            (cor_push),
      .cor_beat            (cor_beat),
      .cor_kind            (cor_kind),
      .cor_room            (cor_room),
      .ev_deadline_stop    (ev_deadline_stop),
      .bp_beats            ('0),
      .ext_wr_valid        (1'b0),
      .ext_wr_sub          ('0),
      .ext_wr_index        ('0),
      .ext_wr_data         ('0),
      .chk_start           (1'b0),
      .chk_done            (),
      .chk_violation_valid (),
      .chk_violation_kind  (),
      .chk_violation_detail(),
      .chk_violation_entry (),
      .ev_bp_fault         (),
      .walk_rd_en          (1'b0),
      .walk_rd_row         ('0),
      .walk_rd_data        (),
      .frame_bits          (frame_bits),
      .frame_syndrome_bits (frame_syndrome_bits),
      .tog_out_valid       (),
      .tog_out_qubits      (),
      .tog_out_qubit_mask  (),
      .ev_readout_limit    ()
  );

  // Lane internals read by the proof
  // These are the only names inside the lane that the harness uses.
  logic [MAX_GENS-1:0] live;
  logic [MAX_GENS-1:0] score_pos;
  logic [MAX_GENS-1:0] score_neg;
  logic window_on;
  logic [BOL_NG_W-1:0] live_weight;
  logic track_busy;
  logic track_load;
  logic tog_valid;
  logic [NUM_ENGINES-1:0] upd_valid;
  logic [NUM_ENGINES*BOL_GEN_W-1:0] result_gen;
  logic sel_start;
  logic sel_done;
  logic sel_found;
  logic [BOL_RANK_W-1:0] sel_rank;
  logic commit_start;
  logic commit_done;
  logic collector_overflow;
  logic collector_done;
  logic expired;

  assign live = u_lane.live;
  assign score_pos = u_lane.score_pos;
  assign score_neg = u_lane.score_neg;
  assign window_on = u_lane.window_on;
  // At W = 1 the count of checks with score +1 is the live weight
  assign live_weight = u_lane.pos_weight;
  assign track_busy = u_lane.track_busy;
  assign track_load = u_lane.track_load;
  assign tog_valid = u_lane.tog_valid;
  assign upd_valid = u_lane.upd_valid;
  assign result_gen = u_lane.result_gen;
  assign sel_start = u_lane.sel_start;
  assign sel_done = u_lane.sel_done;
  assign sel_found = u_lane.sel_found;
  assign sel_rank = u_lane.sel_rank;
  assign commit_start = u_lane.commit_start;
  assign commit_done = u_lane.commit_done;
  assign collector_overflow = u_lane.collector_overflow;
  assign collector_done = u_lane.sweep_done;
  assign expired = u_lane.expired;

  // Syndrome of the frame under the code
  logic [MAX_GENS-1:0] frame_code_syndrome;

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      frame_code_syndrome[check] = ^(check_row[check] & frame_bits);
    end
  end

  // Start from the loaded code and any consistent frame
  // The tables are written straight into the storage of the table RAMs in
  // the first cycle, which spares the proof the load through the write
  // port. The frame may hold any earlier result, with its syndrome.
  // The code tables register each write twice before it reaches a RAM, and
  // the last stage writes in the reset cycle too. A load that has ended has
  // no write left in that stage, so the stage is assumed idle in the first
  // cycle. Left free, it overwrites a preloaded row on the reset edge.
  for (genvar gen = 0; gen < MAX_GENS; gen++) begin : g_preload_gen
    localparam integer Bank = (gen % 8) ^ ((gen / 8) % 8) ^ ((gen / 64) % 8) ^ ((gen / 512) % 2);
    localparam integer Row = gen / BOL_ADJ_BANKS;

    always_comb begin
      if (first_cycle) begin
        assume (u_lane.u_code_tables.u_g2q_ram.g_flops.mem[gen] == {
          gen_entry[gen][BOL_GEN_QUBIT_LSB+:BOL_MAX_WEIGHT*BOL_QUBIT_W],
          gen_entry[gen][0+:BOL_WEIGHT_W]
        });
        assume (u_lane.u_code_tables.g_adj_bank[Bank].u_adj_ram.g_flops.mem[Row] ==
                gen_entry[gen][BOL_ADJ_W-1:0]);
        assume (u_lane.u_code_tables.u_c2g_ram.g_flops.mem[gen] == check_entry[gen]);
      end
    end
  end

  always_comb begin
    if (first_cycle) begin
      frame_consistent : assume (frame_syndrome_bits == frame_code_syndrome);
      frame_in_geometry : assume ((frame_bits >> num_qubits) == '0);
      no_toggle_held : assume (!u_lane.u_tracker.tog_input_valid_reg);
      no_clear_held : assume (!tbl_clear_busy);
      no_write_staged :
      assume (!u_lane.u_code_tables.g2q_write_reg && !u_lane.u_code_tables.c2g_write_reg &&
          u_lane.u_code_tables.q2c_write_reg == '0 && u_lane.u_code_tables.adj_write_reg == '0);
    end
  end

  // Keep the inputs to the lane's interface rules
  // A round or a frame clear waits for an idle lane, the two never meet, and
  // the output FIFO never reports more room than its depth.
  // The table write port and clear stay idle. The port's valid, table,
  // index and data are free inputs and the valid is held low by assumption.
  // Constant data would let synthesis fold the table storage into constants
  // that contradict the preload, which leaves the proof without any trace.
  always_comb begin
    no_table_write : assume (!tbl_wr_valid && !tbl_clear);
    round_when_idle : assume (!round_start || (!first_cycle && idle));
    clear_when_idle : assume (!frame_clear || (!first_cycle && idle && !round_start));
    room_fits : assume (cor_room <= BOL_COR_FIFO_DEPTH);
  end

  // Invariant 1: the frame syndrome is H times the frame, and live equals
  // the measured syndrome XOR the frame syndrome outside a toggle
  logic [MAX_GENS-1:0] measured;
  logic measured_valid = 1'b0;
  logic [MAX_GENS-1:0] live_before;
  logic [MAX_GENS-1:0] frame_syndrome_before;
  logic reload_before = 1'b1;

  always_ff @(posedge clk) begin
    if (frame_clear) begin
      measured <= '0;
      measured_valid <= 1'b1;
    end else if (track_load) begin
      measured <= round_syndrome;
      measured_valid <= 1'b1;
    end
    live_before <= live;
    frame_syndrome_before <= frame_syndrome_bits;
    reload_before <= first_cycle || frame_clear || track_load;
  end

  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      frame_syndrome_is_code : assert (frame_syndrome_bits == frame_code_syndrome);
    end
    if (!first_cycle && measured_valid && !track_busy) begin
      live_matches_frame : assert (live == (measured ^ frame_syndrome_bits));
    end
    if (!first_cycle && measured_valid && !track_busy && WINDOW != 2) begin
      weight_counts_live : assert (live_weight == BOL_NG_W'($countones(live)));
    end
    if (!first_cycle && !reload_before) begin
      toggle_hits_both :
      assert ((live ^ live_before) == (frame_syndrome_bits ^ frame_syndrome_before));
    end
  end

  // Older layer at W = 2
  // The older layer is the live syndrome that the last decode left, so its
  // measured syndrome is read off live and the frame syndrome at each round
  // load. The first round after reset takes any such layer, because live
  // holds through reset and any earlier measured syndrome was possible.
  logic [MAX_GENS-1:0] older_measured;
  logic older_valid = 1'b0;

  always_ff @(posedge clk) begin
    if (frame_clear) begin
      older_measured <= '0;
      older_valid <= 1'b1;
    end else if (track_load) begin
      older_measured <= live ^ frame_syndrome_bits;
      older_valid <= 1'b1;
    end
  end

  wire [MAX_GENS-1:0] newer_layer = measured ^ frame_syndrome_bits;
  wire [MAX_GENS-1:0] older_layer = older_measured ^ frame_syndrome_bits;

  // Invariant 1 in window form, and the count of checks with score +1
  if (WINDOW == 2) begin : g_window_layers
    always_ff @(posedge clk) begin
      if (!first_cycle && measured_valid && older_valid && window_on && !track_busy) begin
        window_pos_in_both : assert (score_pos == (newer_layer & older_layer));
        window_neg_in_neither : assert (score_neg == (~newer_layer & ~older_layer));
      end
      if (!first_cycle && measured_valid && !track_busy) begin
        weight_counts_scores : assert (live_weight == BOL_NG_W'($countones(score_pos)));
      end
    end
  end

  // Invariant 2: every commit lowers the weight by its positive gain
  // The weight is the count of checks with score +1, which at W = 1 is the
  // live weight.
  logic [BOL_RANK_W-1:0] chosen_rank;
  logic [BOL_GAIN_W-1:0] commit_gain;
  logic [BOL_NG_W-1:0] weight_before;
  logic commit_pending = 1'b0;
  logic toggle_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (sel_done && sel_found) begin
      chosen_rank <= sel_rank;
    end
    if (first_cycle) begin
      commit_pending <= 1'b0;
      toggle_seen <= 1'b0;
    end else if (commit_start) begin
      weight_before <= live_weight;
      commit_gain <= bol_rank_gain(chosen_rank);
      commit_pending <= 1'b1;
      toggle_seen <= 1'b0;
    end else if (commit_pending && tog_valid) begin
      toggle_seen <= 1'b1;
    end else if (commit_pending && toggle_seen && !track_busy) begin
      commit_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && commit_start) begin
      commit_gain_positive : assert (bol_rank_gain(chosen_rank) != '0);
    end
    if (!first_cycle && commit_pending && toggle_seen && !tog_valid && !track_busy) begin
      commit_lowers_weight : assert (live_weight == weight_before - BOL_NG_W'(commit_gain));
    end
  end

  // Invariant 3: score counts since the last selection
  logic [1:0] score_count[MAX_GENS];
  logic [1:0] score_count_next[MAX_GENS];
  logic [MAX_GENS-1:0] live_at_select;
  logic [MAX_GENS-1:0] changed;
  logic first_epoch = 1'b1;
  logic overflow_seen;
  logic all_once;
  wire restart = first_cycle || sel_start || (round_start && idle);

  always_comb begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      score_count_next[gen] = score_count[gen];
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (upd_valid[engine] && int'(result_gen[engine*BOL_GEN_W+:BOL_GEN_W]) == gen &&
            score_count_next[gen] != 2'd3) begin
          score_count_next[gen] = score_count_next[gen] + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      score_count[gen] <= restart ? 2'd0 : score_count_next[gen];
    end
    if (restart) begin
      overflow_seen <= 1'b0;
    end else if (collector_overflow) begin
      overflow_seen <= 1'b1;
    end
    if (first_cycle || (round_start && idle)) begin
      live_at_select <= '0;
      first_epoch <= 1'b1;
    end else if (sel_start) begin
      live_at_select <= live;
      first_epoch <= 1'b0;
    end
  end

  // Take the checks of score +1 as changed in the first epoch of a round
  // At W = 1 these are the live bits. At W = 2 a check set in one layer
  // alone is not walked, since no positive gain can come from it.
  assign changed = WINDOW == 2 && first_epoch ? score_pos : live ^ live_at_select;

  // A generator next to a changed check is scored once, any other at most
  // once, and every one once after a set overflow
  always_comb begin
    all_once = 1'b1;
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      if (gen >= int'(num_gens)) begin
        if (score_count[gen] != 2'd0) begin
          all_once = 1'b0;
        end
      end else if ((|(adjacent[gen] & changed)) || overflow_seen) begin
        if (score_count[gen] != 2'd1) begin
          all_once = 1'b0;
        end
      end else if (score_count[gen] > 2'd1) begin
        all_once = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && sel_start) begin
      scored_once : assert (all_once);
    end
  end

  // Progress: a selection follows the collector's done within the bound,
  // unless the deadline has expired
  localparam integer ProgressBound = 16;
  logic selection_due = 1'b0;
  logic [4:0] selection_wait;

  always_ff @(posedge clk) begin
    if (first_cycle || sel_start || expired) begin
      selection_due <= 1'b0;
    end else if (collector_done) begin
      selection_due  <= 1'b1;
      selection_wait <= '0;
    end else if (selection_due && selection_wait != '1) begin
      selection_wait <= selection_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && selection_due) begin
      selection_in_bound : assert (selection_wait < 5'(ProgressBound));
    end
  end

  // One decode round from reset
  // With ONE_ROUND set, the round starts in the first cycle in which the
  // lane is idle, and no other round or frame clear follows. Its flip cap,
  // deadline and measured syndrome stay free.
  logic round_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (round_start) begin
      round_seen <= 1'b1;
    end
  end

  if (ONE_ROUND != 0 || GUIDE_COMMITS != 0) begin : g_one_round
    always_comb begin
      if (!first_cycle) begin
        one_round : assume (round_start == (!round_seen && idle));
        one_round_decode : assume (round_kind == BOL_ROUND_DECODE && !frame_clear);
      end
    end
  end

  // Search guidance for the commit covers
  // The cover task of the commits also fixes an all-ones live syndrome, room
  // and time to spare and a hash set that takes every new generator. Every
  // trace it finds meets the assumptions above, so a cover reached here is
  // reached by the proof's own model.
  if (GUIDE_COMMITS != 0) begin : g_guide
    always_comb begin
      if (!first_cycle) begin
        guide_room : assume (cor_room == BOL_COR_ROOM_W'(BOL_COR_FIFO_DEPTH));
        guide_limits :
        assume (round_params[BOL_PRM_FLIP_CAP_LSB+:BOL_FLIPS_W] == BOL_FLIPS_W'(8) &&
            round_params[BOL_PRM_DEADLINE_LSB+:BOL_CYCLES_W] == BOL_CYCLES_W'(1000) &&
            round_elapsed == '0);
        guide_live : assume (round_syndrome == (frame_syndrome_bits ^ '1));
        guide_set_takes_all :
        assume (u_lane.u_collector.u_hash_set.choose_add == '1 &&
            u_lane.u_collector.u_hash_set.choose_full == '0);
      end
    end
  end

  // Narrowed hash set and output room
  // With ONE_SET_EVENT set, the hash set stand-in takes every new generator
  // in every grant after the first grant in which it reports a fill or holds
  // a lane back. With ONE_ROOM_STRETCH set, the output room is full after
  // the first cycle in which it comes back to full. FULL_ROOM and
  // SET_TAKES_ALL remove the choice altogether. Either choice left free in
  // every cycle makes each step of the proof cost about twice the one
  // before.
  if (ONE_SET_EVENT != 0) begin : g_one_set_event
    logic departed = 1'b0;

    always_ff @(posedge clk) begin
      if (u_lane.u_collector.u_hash_set.full || u_lane.u_collector.u_hash_set.replay) begin
        departed <= 1'b1;
      end
    end

    always_comb begin
      if (departed) begin
        one_set_event :
        assume (u_lane.u_collector.u_hash_set.choose_add == '1 &&
            u_lane.u_collector.u_hash_set.choose_full == '0);
      end
    end
  end

  if (SET_TAKES_ALL != 0) begin : g_set_takes_all
    always_comb begin
      set_takes_all :
      assume (u_lane.u_collector.u_hash_set.choose_add == '1 &&
          u_lane.u_collector.u_hash_set.choose_full == '0);
    end
  end

  wire room_full = cor_room == BOL_COR_ROOM_W'(BOL_COR_FIFO_DEPTH);

  if (ONE_ROOM_STRETCH != 0) begin : g_one_room_stretch
    logic short_seen = 1'b0;
    logic stretch_over = 1'b0;

    always_ff @(posedge clk) begin
      if (!first_cycle && !room_full) begin
        short_seen <= 1'b1;
      end
      if (short_seen && room_full) begin
        stretch_over <= 1'b1;
      end
    end

    always_comb begin
      if (stretch_over) begin
        one_room_stretch : assume (room_full);
      end
    end
  end

  if (FULL_ROOM != 0) begin : g_full_room
    always_comb begin
      if (!first_cycle) begin
        full_room : assume (room_full);
      end
    end
  end

  // Reach points: the first selection, two commits, the selection after
  // them, a sweep fallback and a deadline stop
  logic [1:0] commits = '0;

  always_ff @(posedge clk) begin
    if (!first_cycle && commit_done && commits != 2'd3) begin
      commits <= commits + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      first_selection : cover (sel_start && commits == 2'd0);
      first_commit : cover (commit_done && commits == 2'd0);
      second_commit : cover (commit_done && commits == 2'd1);
      rescore_after_second : cover (sel_start && commits == 2'd2);
      sweep_fallback : cover (collector_overflow);
      deadline_stop : cover (ev_deadline_stop);
    end
  end

  // Reach a commit at W = 2 with a check of score 0
  if (WINDOW == 2) begin : g_window_cover
    always_ff @(posedge clk) begin
      if (!first_cycle) begin
        mixed_commit : cover (commit_start && window_on && (score_pos | score_neg) != '1);
      end
    end
  end

endmodule
