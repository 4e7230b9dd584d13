// Tracker proof harness

module bol_tracker_formal #(
    parameter integer MAX_QUBITS = 8,
    parameter integer MAX_GENS   = 4,
    parameter integer HAS_WINDOW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic frame_clear,
    input logic round_load,
    input logic round_window,
    input logic [MAX_GENS-1:0] measured,
    input logic tog_valid,
    input logic [8*11-1:0] tog_qubits,
    input logic [7:0] tog_qubit_mask,
    input logic [16*10-1:0] tog_checks,
    input logic [15:0] tog_check_mask,
    input logic [MAX_GENS*MAX_QUBITS-1:0] check_choice
);

  `include "bol_defs.vh"

  // Code under proof, a free constant
  // It is taken from a free input in the first cycle and held in flops with
  // a mux. A flop that only holds itself would be optimised into an unknown
  // that takes a new value at every use.
  logic first_cycle = 1'b1;
  logic [MAX_GENS*MAX_QUBITS-1:0] check_bits;
  logic [MAX_GENS*MAX_QUBITS-1:0] check_reg;
  logic [MAX_QUBITS-1:0] check_row[MAX_GENS];

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  assign check_bits = first_cycle ? check_choice : check_reg;

  always_ff @(posedge clk) begin
    check_reg <= check_bits;
  end

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      check_row[check] = check_bits[check*MAX_QUBITS+:MAX_QUBITS];
    end
  end

  function automatic logic [MAX_GENS-1:0] code_syndrome(input logic [MAX_QUBITS-1:0] qubits);
    for (int check = 0; check < MAX_GENS; check++) begin
      code_syndrome[check] = ^(check_row[check] & qubits);
    end
  endfunction

  // Qubit and check sets of a toggle, duplicates cancelling
  function automatic logic [MAX_QUBITS-1:0] qubit_set(input logic [8*11-1:0] qubits,
                                                      input logic [7:0] mask);
    qubit_set = '0;
    for (int slot = 0; slot < 8; slot++) begin
      if (mask[slot]) begin
        qubit_set = qubit_set ^ (MAX_QUBITS'(1) << qubits[slot*11+:11]);
      end
    end
  endfunction

  function automatic logic [MAX_GENS-1:0] check_set(input logic [16*10-1:0] checks,
                                                    input logic [15:0] mask);
    check_set = '0;
    for (int slot = 0; slot < 16; slot++) begin
      if (mask[slot]) begin
        check_set = check_set ^ (MAX_GENS'(1) << checks[slot*10+:10]);
      end
    end
  endfunction

  logic [MAX_GENS-1:0] live;
  logic [MAX_GENS-1:0] score_pos;
  logic [MAX_GENS-1:0] score_neg;
  logic [BOL_NG_W-1:0] pos_weight;
  logic pos_zero;
  logic window_on;
  logic busy;
  logic [MAX_QUBITS-1:0] frame;
  logic [MAX_GENS-1:0] frame_syndrome;

  bol_tracker #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS),
      .HAS_WINDOW(HAS_WINDOW)
  ) u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_clear   (frame_clear),
      .round_load    (round_load),
      .round_window  (round_window),
      .measured      (measured),
      .tog_valid     (tog_valid),
      .tog_qubits    (tog_qubits),
      .tog_qubit_mask(tog_qubit_mask),
      .tog_checks    (tog_checks),
      .tog_check_mask(tog_check_mask),
      .live          (live),
      .score_pos     (score_pos),
      .score_neg     (score_neg),
      .pos_weight    (pos_weight),
      .pos_zero      (pos_zero),
      .window_on     (window_on),
      .busy          (busy),
      .frame         (frame),
      .frame_syndrome(frame_syndrome)
  );

  // Start in reset from any frame with its syndrome
  // A toggle may be in flight in the reset cycle, since the frame holds
  // through a reset, but it must be one that the lane could have issued.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
      assume (frame_syndrome == code_syndrome(frame));
      assume (!u_tracker.tog_input_valid_reg || check_set(
          u_tracker.tog_checks_reg, u_tracker.tog_check_mask_reg
      ) == code_syndrome(
          qubit_set(u_tracker.tog_qubits_reg, u_tracker.tog_qubit_mask_reg)
      ));
    end
  end

  // Keep the inputs to the lane's rules
  // A toggle names qubits and checks inside the build, and its checks are
  // the syndrome of its qubits. A round load or a frame clear comes only
  // when no toggle is in flight, and never with one.
  always_comb begin
    for (int slot = 0; slot < 8; slot++) begin
      assume (!tog_valid || !tog_qubit_mask[slot] || tog_qubits[slot*11+:11] < MAX_QUBITS);
    end
    for (int slot = 0; slot < 16; slot++) begin
      assume (!tog_valid || !tog_check_mask[slot] || tog_checks[slot*10+:10] < MAX_GENS);
    end
    toggle_is_code :
    assume (!tog_valid || check_set(
        tog_checks, tog_check_mask
    ) == code_syndrome(
        qubit_set(tog_qubits, tog_qubit_mask)
    ));
    load_when_quiet : assume (!round_load || (!busy && !tog_valid && !frame_clear));
    clear_when_quiet : assume (!frame_clear || (!busy && !tog_valid));
    toggle_after_load :
    assume (!tog_valid || !(u_tracker.load_group_valid_reg || u_tracker.load_block_valid_reg));
  end

  // Shadows of the measured syndromes of the last two decoded rounds
  // A reset forgets both, since the layers hold through it and the proof
  // starts from any frame.
  logic [MAX_GENS-1:0] measured_shadow;
  logic [MAX_GENS-1:0] older_shadow;
  logic measured_valid = 1'b0;
  logic older_valid = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measured_valid <= 1'b0;
      older_valid <= 1'b0;
    end else if (frame_clear) begin
      measured_shadow <= '0;
      older_shadow <= '0;
      measured_valid <= 1'b1;
      older_valid <= 1'b1;
    end else if (round_load) begin
      measured_shadow <= measured;
      older_shadow <= measured_shadow;
      measured_valid <= 1'b1;
      older_valid <= measured_valid;
    end
  end

  // Layers under the current frame
  wire [MAX_GENS-1:0] newer_layer = measured_shadow ^ frame_syndrome;
  wire [MAX_GENS-1:0] older_layer = older_shadow ^ frame_syndrome;

  // Invariant 1 in window form
  // The newer layer is the live syndrome. The scores follow both layers at
  // W = 2 and the live syndrome alone at W = 1.
  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      frame_syndrome_is_code : assert (frame_syndrome == code_syndrome(frame));
    end
    if (!first_cycle && measured_valid) begin
      live_matches_frame : assert (live == newer_layer);
    end
    if (!first_cycle && measured_valid && !window_on) begin
      single_pos_is_live : assert (score_pos == live);
      single_neg_is_clear : assert (score_neg == ~live);
    end
    if (!first_cycle && older_valid && window_on) begin
      window_pos_in_both : assert (score_pos == (newer_layer & older_layer));
      window_neg_in_neither : assert (score_neg == (~newer_layer & ~older_layer));
    end
  end

  // Toggle as sampled for the count
  // These shadows take the check set and the scores that the toggle meets,
  // in the same edge as the tracker samples its slots.
  logic [BOL_MAX_ADJ*BOL_CHECK_W-1:0] sample_checks;
  logic [MAX_GENS-1:0] sample_toggle;
  logic [MAX_GENS-1:0] sample_pos;
  logic [MAX_GENS-1:0] sample_neg;

  always_ff @(posedge clk) begin
    if (u_tracker.tog_input_valid_reg) begin
      sample_checks <= u_tracker.tog_checks_reg;
      sample_toggle <= check_set(u_tracker.tog_checks_reg, u_tracker.tog_check_mask_reg);
      sample_pos <= score_pos;
      sample_neg <= score_neg;
    end
  end

  function automatic logic [BOL_MAX_ADJ-1:0] slots_naming(input integer check);
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      slots_naming[slot] = sample_checks[slot*BOL_CHECK_W+:BOL_CHECK_W] == BOL_CHECK_W'(check);
    end
  endfunction

  // Count of checks with score +1
  // Every stage of the toggle pipeline holds a change that the count has not
  // taken yet. The load pipeline replaces the count when it ends, and no
  // toggle or clear meets it.
  wire [BOL_NG_W-1:0] pos_count = BOL_NG_W'($countones(score_pos));
  wire [BOL_NG_W-1:0] live_count = BOL_NG_W'($countones(live));
  wire load_counting = u_tracker.load_group_valid_reg || u_tracker.load_block_valid_reg;
  wire toggle_counting = u_tracker.tog_input_valid_reg || u_tracker.tog_sample_valid_reg ||
      u_tracker.tog_count_valid_reg;
  logic [BOL_NG_W-1:0] count_owed;

  always_comb begin
    count_owed = '0;
    if (u_tracker.tog_count_valid_reg) begin
      count_owed = BOL_NG_W'(u_tracker.rise_count_reg) - BOL_NG_W'(u_tracker.fall_count_reg);
    end
    if (u_tracker.tog_sample_valid_reg) begin
      count_owed = count_owed + BOL_NG_W'($countones(sample_toggle & sample_neg)) -
          BOL_NG_W'($countones(sample_toggle & sample_pos));
    end
  end

  // Sampled slots match the toggled checks
  // Each toggled check is named by exactly one counted slot, and a counted
  // slot carries the scores of its check. The induction needs these to get
  // from the slot counts to the count of checks.
  always_ff @(posedge clk) begin
    if (!first_cycle && u_tracker.tog_sample_valid_reg) begin
      for (int check = 0; check < MAX_GENS; check++) begin
        assert ($countones(u_tracker.effective_reg & slots_naming(check)) == sample_toggle[check]);
      end
      for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
        assert (!u_tracker.effective_reg[slot] ||
                (sample_checks[slot*BOL_CHECK_W+:BOL_CHECK_W] < MAX_GENS &&
                 u_tracker.old_pos_reg[slot] == sample_pos[sample_checks[slot*BOL_CHECK_W+:BOL_CHECK_W]] &&
                 u_tracker.old_neg_reg[slot] == sample_neg[sample_checks[slot*BOL_CHECK_W+:BOL_CHECK_W]]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      pipelines_apart :
      assert (!(u_tracker.load_group_valid_reg && u_tracker.load_block_valid_reg) &&
              !(load_counting && toggle_counting));
      zero_flag_is_count : assert (pos_zero == (pos_weight == '0));
    end
    if (!first_cycle && measured_valid && u_tracker.load_block_valid_reg) begin
      load_count_is_scores : assert (u_tracker.load_weight_next == pos_count);
    end
    if (!first_cycle && measured_valid && !load_counting) begin
      weight_owes_toggles : assert (pos_weight + count_owed == pos_count);
    end
    if (!first_cycle && measured_valid && !busy) begin
      weight_counts_scores : assert (pos_weight == pos_count);
    end
    if (!first_cycle && measured_valid && !busy && !window_on) begin
      weight_counts_live : assert (pos_weight == live_count);
    end
  end

  // Toggle held for the frame is the code's
  // This step of the induction ties the registered toggle to the code.
  always_ff @(posedge clk) begin
    if (!first_cycle && u_tracker.tog_input_valid_reg) begin
      held_toggle_is_code :
      assert (check_set(
          u_tracker.tog_checks_reg, u_tracker.tog_check_mask_reg
      ) == code_syndrome(
          qubit_set(u_tracker.tog_qubits_reg, u_tracker.tog_qubit_mask_reg)
      ));
    end
  end

endmodule
