// Commit and tracker proof harness

module bol_commit_formal #(
    parameter integer MAX_QUBITS = 8,
    parameter integer MAX_GENS   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [9:0] start_gen,
    input logic [7:0] start_mask,
    input logic [4+8*11-1:0] g2q_data,
    input logic [4+5+16*18-1:0] adj_data,
    input logic frame_clear,
    input logic round_load,
    input logic round_window,
    input logic [MAX_GENS-1:0] measured
);

  `include "bol_defs.vh"

  // Commit and tracker as the lane connects them
  logic g2q_rd_en;
  logic [BOL_GEN_W-1:0] g2q_rd_index;
  logic adj_rd_en;
  logic [BOL_GEN_W-1:0] adj_rd_index;
  logic tog_valid;
  logic [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits;
  logic [BOL_MAX_WEIGHT-1:0] tog_qubit_mask;
  logic [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks;
  logic [BOL_MAX_ADJ-1:0] tog_check_mask;
  logic cor_push;
  logic [BOL_AXIS_W-1:0] cor_beat;
  logic changed_valid;
  logic [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  logic [BOL_MAX_ADJ-1:0] changed_mask;
  logic commit_busy;
  logic commit_done;
  logic [MAX_GENS-1:0] live;
  logic [MAX_GENS-1:0] score_pos;
  logic [MAX_GENS-1:0] score_neg;
  logic [BOL_NG_W-1:0] pos_weight;
  logic pos_zero;
  logic window_on;
  logic track_busy;
  logic [MAX_QUBITS-1:0] frame;
  logic [MAX_GENS-1:0] frame_syndrome;

  bol_commit #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_gen     (start_gen),
      .start_mask    (start_mask),
      .g2q_rd_en     (g2q_rd_en),
      .g2q_rd_index  (g2q_rd_index),
      .g2q_rd_data   (g2q_data),
      .adj_rd_en     (adj_rd_en),
      .adj_rd_index  (adj_rd_index),
      .adj_rd_data   (adj_data),
      .tog_valid     (tog_valid),
      .tog_qubits    (tog_qubits),
      .tog_qubit_mask(tog_qubit_mask),
      .tog_checks    (tog_checks),
      .tog_check_mask(tog_check_mask),
      .cor_push      (cor_push),
      .cor_beat      (cor_beat),
      .changed_valid (changed_valid),
      .changed_checks(changed_checks),
      .changed_mask  (changed_mask),
      .busy          (commit_busy),
      .done          (commit_done)
  );

  bol_tracker #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS)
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
      .busy          (track_busy),
      .frame         (frame),
      .frame_syndrome(frame_syndrome)
  );

  // Fields of the entries as the table returns them
  wire [BOL_WEIGHT_W-1:0] weight = g2q_data[0+:BOL_WEIGHT_W];
  wire [BOL_ADJ_COUNT_W-1:0] count = adj_data[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W];

  function automatic logic [BOL_QUBIT_W-1:0] qubit_of(input int slot);
    return g2q_data[BOL_G2Q_QUBIT_LSB+slot*BOL_QUBIT_W+:BOL_QUBIT_W];
  endfunction

  function automatic logic [BOL_CHECK_W-1:0] check_of(input int slot);
    return adj_data[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
  endfunction

  function automatic logic [BOL_MASK_W-1:0] mask_of(input int slot);
    return adj_data[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+BOL_CHECK_W+:BOL_MASK_W];
  endfunction

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Commit in flight, from start until the tracker has applied it
  logic pending;
  logic read_done;
  logic [BOL_GEN_W-1:0] gen_held;
  logic [BOL_MASK_W-1:0] subset_held;

  // Keep the inputs to the lane's and the loader's rules
  // Reset comes only in the first cycle. A commit starts only while the
  // commit and the tracker are idle, with a subset inside the generator's
  // weight. A round load or a frame clear comes only between commits. The
  // entries hold a weight of 1 to 8 and a count of at most 16, qubits and
  // checks inside the build, ascending checks, and zero slots past the
  // weight and count, as the loader writes them.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    start_when_idle : assume (!start || (!commit_busy && !track_busy && !pending));
    load_between_commits :
    assume (!(round_load || frame_clear) || (!start && !commit_busy && !track_busy && !pending));
    assume (!(round_load && frame_clear));
    assume (weight != 0 && weight <= BOL_WEIGHT_W'(BOL_MAX_WEIGHT));
    assume (count <= BOL_ADJ_COUNT_W'(BOL_MAX_ADJ));
    for (int slot = 0; slot < BOL_MAX_WEIGHT; slot++) begin
      if (BOL_WEIGHT_W'(slot) < weight) begin
        assume (qubit_of(slot) < BOL_QUBIT_W'(MAX_QUBITS));
      end else begin
        assume (qubit_of(slot) == 0);
      end
    end
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      if (BOL_ADJ_COUNT_W'(slot) < count) begin
        assume (check_of(slot) < BOL_CHECK_W'(MAX_GENS));
        assume (slot == 0 || check_of(slot - 1) < check_of(slot));
        assume ((mask_of(slot) >> weight) == 0);
      end else begin
        assume (check_of(slot) == 0 && mask_of(slot) == 0);
      end
    end
    if (read_done) begin
      assume ((subset_held >> weight) == 0);
    end
  end

  // Frame bits and checks that the subset toggles, by the entries
  logic [MAX_QUBITS-1:0] qubit_flips;
  logic [  MAX_GENS-1:0] check_flips;

  always_comb begin
    qubit_flips = '0;
    check_flips = '0;
    for (int slot = 0; slot < BOL_MAX_WEIGHT; slot++) begin
      if (subset_held[slot]) begin
        qubit_flips = qubit_flips ^ (MAX_QUBITS'(1) << qubit_of(slot));
      end
    end
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      if (^(mask_of(slot) & subset_held)) begin
        check_flips = check_flips ^ (MAX_GENS'(1) << check_of(slot));
      end
    end
  end

  // State before the commit and the toggles it owes
  logic [MAX_QUBITS-1:0] frame_before;
  logic [MAX_GENS-1:0] live_before;
  logic [MAX_GENS-1:0] pos_before;
  logic [MAX_GENS-1:0] frame_syndrome_before;
  logic [BOL_NG_W-1:0] weight_before;
  logic [MAX_QUBITS-1:0] qubits_owed;
  logic [MAX_GENS-1:0] checks_owed;
  logic entries_read;
  logic reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      read_done <= 1'b0;
      entries_read <= 1'b0;
    end else if (start) begin
      pending <= 1'b1;
      read_done <= 1'b0;
      entries_read <= 1'b0;
      gen_held <= start_gen;
      subset_held <= start_mask;
      frame_before <= frame;
      live_before <= live;
      frame_syndrome_before <= frame_syndrome;
      pos_before <= score_pos;
      weight_before <= pos_weight;
    end else begin
      // The table answers a read in the next cycle
      read_done <= g2q_rd_en;
      if (read_done) begin
        entries_read <= 1'b1;
        qubits_owed  <= qubit_flips;
        checks_owed  <= check_flips;
      end
      if (pending && !commit_busy && !track_busy) begin
        pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reported <= 1'b0;
    end else if (changed_valid) begin
      reported <= 1'b1;
    end
  end

  // Changed checks as a set
  logic [MAX_GENS-1:0] changed_set;

  always_comb begin
    changed_set = '0;
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      if (changed_mask[slot]) begin
        changed_set = changed_set ^ (MAX_GENS'(1) << changed_checks[slot*BOL_CHECK_W+:BOL_CHECK_W]);
      end
    end
  end

  // The commit's own reads and toggles
  always_ff @(posedge clk) begin
    if (!first_cycle && (g2q_rd_en || adj_rd_en)) begin
      reads_own_entries :
      assert (pending && g2q_rd_en && adj_rd_en && g2q_rd_index == gen_held && adj_rd_index == gen_held);
    end
    if (!first_cycle && changed_valid) begin
      changes_reported_once : assert (pending && entries_read && !reported);
      changes_are_toggles : assert (changed_set == checks_owed);
    end
    if (!first_cycle && pending && !commit_busy && !track_busy) begin
      frame_toggled : assert (entries_read && reported && frame == (frame_before ^ qubits_owed));
      checks_toggled :
      assert (live == (live_before ^ checks_owed) &&
              frame_syndrome == (frame_syndrome_before ^ checks_owed));
      weight_follows_scores :
      assert (pos_weight - weight_before == BOL_NG_W'($countones(
          score_pos
      )) - BOL_NG_W'($countones(
          pos_before
      )));
    end
    if (!first_cycle && !pending && !start) begin
      idle_between_commits : assert (!commit_busy && !tog_valid && !changed_valid);
    end
  end

  // Points the proof must reach
  logic [1:0] beats;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      beats <= '0;
    end else if (cor_push && beats != 2'd3) begin
      beats <= beats + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && pending && !commit_busy && !track_busy) begin
      commit_applied : cover (frame != frame_before && live != live_before);
      two_beat_commit : cover (beats == 2'd2 && pos_weight != weight_before);
    end
  end

endmodule
