// Scoring engine proof harness

module bol_score_engine_formal #(
    parameter integer MAX_GENS   = 16,
    parameter integer HAS_WINDOW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [9:0] in_gen,
    input logic [1:0] in_tag,
    input logic [4:0] adj_count,
    input logic [16*4-1:0] adj_checks,
    input logic [16*4-1:0] adj_masks,
    input logic [MAX_GENS-1:0] score_pos,
    input logic [MAX_GENS-1:0] score_neg,
    input logic [4:0] pair_gain_a,
    input logic [3:0] pair_size_a,
    input logic [4:0] pair_gain_b,
    input logic [3:0] pair_size_b
);

  `include "bol_defs.vh"
  `include "bol_rank_inverse.vh"

  localparam int Latency = 6;
  localparam int Weight = 4;
  localparam int Subsets = 1 << Weight;
  localparam int Slots = 16;
  localparam int CheckW = 4;

  // Adjacency entry of a weight-4 generator
  // The check indices and masks are narrowed by wiring, since the loader
  // refuses a check at or above the check count and a mask bit past the
  // weight. Slots past the count are left free.
  logic [BOL_ADJ_W-1:0] in_adj;

  always_comb begin
    in_adj = '0;
    in_adj[0+:BOL_WEIGHT_W] = BOL_WEIGHT_W'(Weight);
    in_adj[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] = adj_count;
    for (int slot = 0; slot < Slots; slot++) begin
      in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_ADJ_SLOT_W] = {
        4'b0, adj_masks[slot*Weight+:Weight], 6'b0, adj_checks[slot*CheckW+:CheckW]
      };
    end
  end

  logic out_valid;
  logic [BOL_GEN_W-1:0] out_gen;
  logic [BOL_EPOCH_TAG_W-1:0] out_tag;
  logic [BOL_RANK_W-1:0] out_rank;
  logic [BOL_MASK_W-1:0] out_mask;

  bol_score_engine #(
      .MAX_GENS  (MAX_GENS),
      .HAS_WINDOW(HAS_WINDOW)
  ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_gen   (in_gen),
      .in_tag   (in_tag),
      .in_adj   (in_adj),
      .score_pos(score_pos),
      .score_neg(score_neg),
      .out_valid(out_valid),
      .out_gen  (out_gen),
      .out_tag  (out_tag),
      .out_rank (out_rank),
      .out_mask (out_mask)
  );

  // Keep the entry to the loader's rules
  // Present checks are distinct, the count is at most 16, and a qubit lies
  // in at most eight of the generator's masks. The loader also keeps the
  // checks in ascending order, which the engine does not need.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    count_in_limit : assume (adj_count <= 5'(Slots));
    for (int slot = 0; slot < Slots; slot++) begin
      for (int other = slot + 1; other < Slots; other++) begin
        assume (5'(other) >= adj_count ||
                adj_checks[slot*CheckW+:CheckW] != adj_checks[other*CheckW+:CheckW]);
      end
    end
    for (int position = 0; position < Weight; position++) begin
      assume (masks_holding(position) <= 5'(BOL_MAX_QUBIT_CHECKS));
    end
  end

  function automatic logic [4:0] masks_holding(input int position);
    masks_holding = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (5'(slot) < adj_count && adj_masks[slot*Weight+position]) begin
        masks_holding = masks_holding + 5'd1;
      end
    end
  endfunction

  // Score of a check: +1, -1 or 0, and without the window +1 or -1
  // The scores are left free, so a check can be set in both vectors,
  // which the tracker never does. The +1 then stands, so that the result
  // is still defined and the proof needs no assumption on the pair.
  function automatic logic signed [1:0] check_score(input logic [CheckW-1:0] check);
    if (score_pos[check]) begin
      return 2'sd1;
    end else if (HAS_WINDOW == 0 || score_neg[check]) begin
      return -2'sd1;
    end else begin
      return 2'sd0;
    end
  endfunction

  // Share of one present check in the gain of a subset: its score if the
  // subset toggles it, else 0
  function automatic logic signed [1:0] slot_share(input int slot, input logic [Weight-1:0] subset);
    if (^(adj_masks[slot*Weight+:Weight] & subset)) begin
      return check_score(adj_checks[slot*CheckW+:CheckW]);
    end else begin
      return 2'sd0;
    end
  endfunction

  // Drop of one present check in the count of checks at +1
  function automatic logic signed [1:0] slot_drop(input int slot, input logic [Weight-1:0] subset);
    logic [CheckW-1:0] check;
    logic after;
    check = adj_checks[slot*CheckW+:CheckW];
    after = check_score(check) != 2'sd0 &&
        (score_pos[check] ^ (^(adj_masks[slot*Weight+:Weight] & subset)));
    return $signed({1'b0, score_pos[check]}) - $signed({1'b0, after});
  endfunction

  // Checks at +1 after a subset is flipped
  // A flip toggles a check in both layers, so +1 and -1 swap places and a
  // check at 0 stays at 0.
  function automatic logic [4:0] pos_after(input logic [Weight-1:0] subset);
    pos_after = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (5'(slot) < adj_count) begin
        logic [CheckW-1:0] check;
        check = adj_checks[slot*CheckW+:CheckW];
        if (check_score(check) != 2'sd0) begin
          pos_after = pos_after + 5'(score_pos[check] ^ (^(adj_masks[slot*Weight+:Weight] & subset)));
        end
      end
    end
  endfunction

  // Rank of a (gain, size) pair: one above the count of feasible pairs that
  // it beats by gain per qubit, then by gain. A feasible pair has a gain of
  // 1 to 16 and at most eight per qubit, and a size of 1 to 8. It is
  // evaluated once for every pair while the harness is elaborated.
  function automatic int order_rank(input int gain, input int size);
    int below;
    below = 0;
    for (int other_size = 1; other_size <= BOL_MAX_WEIGHT; other_size++) begin
      for (int other_gain = 1; other_gain <= BOL_MAX_ADJ; other_gain++) begin
        if (other_gain <= BOL_MAX_QUBIT_CHECKS * other_size &&
            (gain * other_size > other_gain * size ||
             (gain * other_size == other_gain * size && gain > other_gain))) begin
          below++;
        end
      end
    end
    return below + 1;
  endfunction

  function automatic logic feasible(input logic [4:0] gain, input logic [3:0] size);
    return gain != 0 && gain <= 5'(BOL_MAX_ADJ) && size != 0 && size <= 4'(BOL_MAX_WEIGHT) &&
        9'(gain) <= 9'(BOL_MAX_QUBIT_CHECKS) * 9'(size);
  endfunction

  // Ranks of every pair, indexed by {gain, size}, 0 for an infeasible pair
  function automatic logic [512*BOL_RANK_W-1:0] rank_table();
    rank_table = '0;
    for (int size = 1; size <= BOL_MAX_WEIGHT; size++) begin
      for (int gain = 1; gain <= BOL_MAX_ADJ; gain++) begin
        if (gain <= BOL_MAX_QUBIT_CHECKS * size) begin
          rank_table[(gain*16+size)*BOL_RANK_W+:BOL_RANK_W] = BOL_RANK_W'(order_rank(gain, size));
        end
      end
    end
  endfunction

  localparam logic [512*BOL_RANK_W-1:0] RankTable = rank_table();

  function automatic logic [BOL_RANK_W-1:0] pair_rank(input logic [4:0] gain,
                                                      input logic [3:0] size);
    return RankTable[{gain, size}*BOL_RANK_W+:BOL_RANK_W];
  endfunction

  // Order of the specification: larger gain per qubit, then larger gain,
  // then fewer qubits
  function automatic logic pair_better(input logic [4:0] gain, input logic [3:0] size,
                                       input logic [4:0] other_gain, input logic [3:0] other_size);
    if (9'(gain) * 9'(other_size) != 9'(other_gain) * 9'(size)) begin
      return 9'(gain) * 9'(other_size) > 9'(other_gain) * 9'(size);
    end else if (gain != other_gain) begin
      return gain > other_gain;
    end else begin
      return size < other_size;
    end
  endfunction

  // The rank orders feasible pairs as the specification does
  // Two ranks are equal only for one pair, so a higher rank is a better
  // subset, and an equal rank leaves the tie to the lower mask.
  always_comb begin
    if (feasible(pair_gain_a, pair_size_a) && feasible(pair_gain_b, pair_size_b)) begin
      rank_follows_order :
      assert (pair_rank(
          pair_gain_a, pair_size_a
      ) != 0 && (pair_rank(
          pair_gain_a, pair_size_a
      ) > pair_rank(
          pair_gain_b, pair_size_b
      )) == pair_better(
          pair_gain_a, pair_size_a, pair_gain_b, pair_size_b
      ) && (pair_rank(
          pair_gain_a, pair_size_a
      ) == pair_rank(
          pair_gain_b, pair_size_b
      )) == (pair_gain_a == pair_gain_b && pair_size_a == pair_size_b));
    end
  end

  // Score bits of the present checks, and the count that the engine keeps
  // for every subset: the checks at +1 after the flip
  logic [Slots-1:0] present_pos;
  logic [Slots-1:0] present_neg;
  logic [4:0] pos_count;
  logic [Subsets*5-1:0] new_weights;

  always_comb begin
    present_pos = '0;
    present_neg = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      present_pos[slot] = 5'(slot) < adj_count && score_pos[adj_checks[slot*CheckW+:CheckW]];
      present_neg[slot] = 5'(slot) < adj_count && score_neg[adj_checks[slot*CheckW+:CheckW]];
    end
    pos_count   = 5'($countones(present_pos));
    new_weights = '0;
    for (int subset = 1; subset < Subsets; subset++) begin
      new_weights[subset*5+:5] = pos_after(Weight'(subset));
    end
  end

  // Best subset by enumeration
  // The gain of each subset is taken as the drop in the count of checks at
  // +1, which is near the engine's own form. Bitwuzla did not finish in 5
  // minutes a proof that this drop equals the sum of the scores over all
  // 16 checks at once, so gain_is_score_sum checks it check by check, and
  // the two sums agree because their terms do.
  // Every subset with a positive gain is feasible under the loader's rules.
  // Each is compared with the best so far in ascending mask order and
  // replaces it only when its rank is higher, so ties keep the lower mask.
  logic [Subsets*6-1:0] gains;
  logic [Subsets*BOL_RANK_W-1:0] subset_ranks;
  logic all_feasible;
  logic gains_are_sums;
  logic [Weight-1:0] best_mask;
  logic [BOL_RANK_W-1:0] best_rank;

  always_comb begin
    gains = '0;
    subset_ranks = '0;
    all_feasible = 1'b1;
    gains_are_sums = 1'b1;
    best_mask = '0;
    best_rank = '0;
    for (int subset = 1; subset < Subsets; subset++) begin
      logic signed [5:0] gain;
      logic [3:0] size;
      logic [BOL_RANK_W-1:0] rank;
      gain = $signed({1'b0, pos_count}) - $signed({1'b0, pos_after(Weight'(subset))});
      size = 4'($countones(Weight'(subset)));
      rank = gain > 0 ? pair_rank(gain[4:0], size) : '0;
      gains[subset*6+:6] = gain;
      subset_ranks[subset*BOL_RANK_W+:BOL_RANK_W] = rank;
      if (gain > 0 && !feasible(gain[4:0], size)) begin
        all_feasible = 1'b0;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (5'(slot) < adj_count && slot_drop(
                slot, Weight'(subset)
            ) != slot_share(
                slot, Weight'(subset)
            )) begin
          gains_are_sums = 1'b0;
        end
      end
      if (rank > best_rank) begin
        best_mask = Weight'(subset);
        best_rank = rank;
      end
    end
  end

  always_comb begin
    drops_feasible : assert (all_feasible);
    gain_is_score_sum : assert (gains_are_sums);
  end

  // Expected results, delayed by the engine's latency
  logic [Latency-1:0] valid_pipe;
  logic [Latency*BOL_GEN_W-1:0] gen_pipe;
  logic [Latency*BOL_EPOCH_TAG_W-1:0] tag_pipe;
  logic [Latency*Weight-1:0] mask_pipe;
  logic [Latency*BOL_RANK_W-1:0] best_rank_pipe;
  logic [Latency*Subsets*6-1:0] gains_pipe;
  logic [Latency*Slots-1:0] present_pipe;
  logic [Slots-1:0] present_neg_reg;
  logic [Latency*5-1:0] pos_count_pipe;
  logic [Latency*Subsets*5-1:0] new_weight_pipe;
  logic [Latency*Subsets*BOL_RANK_W-1:0] rank_pipe;
  logic [3:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Latency-2:0], in_valid};
    end
    gen_pipe <= {gen_pipe[(Latency-1)*BOL_GEN_W-1:0], in_gen};
    tag_pipe <= {tag_pipe[(Latency-1)*BOL_EPOCH_TAG_W-1:0], in_tag};
    mask_pipe <= {mask_pipe[(Latency-1)*Weight-1:0], best_mask};
    best_rank_pipe <= {best_rank_pipe[(Latency-1)*BOL_RANK_W-1:0], best_rank};
    gains_pipe <= {gains_pipe[(Latency-1)*Subsets*6-1:0], gains};
    present_pipe <= {present_pipe[(Latency-1)*Slots-1:0], present_pos};
    present_neg_reg <= present_neg;
    pos_count_pipe <= {pos_count_pipe[(Latency-1)*5-1:0], pos_count};
    new_weight_pipe <= {new_weight_pipe[(Latency-1)*Subsets*5-1:0], new_weights};
    rank_pipe <= {rank_pipe[(Latency-1)*Subsets*BOL_RANK_W-1:0], subset_ranks};
  end

  // Count the cycles since the start, up to the latency
  always_ff @(posedge clk) begin
    if (first_cycle) begin
      filled <= 4'd1;
    end else if (filled < 4'(Latency)) begin
      filled <= filled + 4'd1;
    end
  end

  wire settled = !first_cycle && filled == 4'(Latency);
  wire [Weight-1:0] expected_mask = mask_pipe[(Latency-1)*Weight+:Weight];
  wire [BOL_RANK_W-1:0] expected_rank = best_rank_pipe[(Latency-1)*BOL_RANK_W+:BOL_RANK_W];
  wire [Subsets*6-1:0] result_gains = gains_pipe[(Latency-1)*Subsets*6+:Subsets*6];
  wire [5:0] named_gain = result_gains[out_mask[Weight-1:0]*6+:6];

  // Stage values on the way, which split the proof into smaller steps
  // The engine gathers the score bits in its first stage, counts the
  // changed checks at +1 of every subset in its third and ranks every
  // subset in its fourth. Subsets past the weight rank 0.
  logic ranks_match;

  always_comb begin
    ranks_match = 1'b1;
    for (int subset = 1; subset < 1 << BOL_MASK_W; subset++) begin
      if (u_engine.rank_reg[subset*BOL_RANK_W+:BOL_RANK_W] !=
          (subset < Subsets ? rank_pipe[(3*Subsets+subset)*BOL_RANK_W+:BOL_RANK_W] : '0)) begin
        ranks_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && filled >= 4'd1) begin
      gathered : assert (u_engine.gather_pos_reg == present_pipe[0+:Slots]);
    end
    if (!first_cycle && filled >= 4'd1 && HAS_WINDOW != 0) begin
      gathered_neg : assert (u_engine.g_window.gather_neg_reg == present_neg_reg);
    end
    if (!first_cycle && filled >= 4'd3) begin
      counted :
      assert (u_engine.count_old_weight_reg == pos_count_pipe[2*5+:5] &&
              u_engine.new_weight_reg[Subsets*5-1:5] == new_weight_pipe[2*Subsets*5+5+:(Subsets-1)*5]);
    end
    if (!first_cycle && filled >= 4'd4) begin
      ranked : assert (ranks_match);
    end
  end

  // Results at the full latency
  always_ff @(posedge clk) begin
    if (!first_cycle) begin
      result_latency : assert (out_valid == valid_pipe[Latency-1]);
    end
    if (settled && out_valid) begin
      result_names_input :
      assert (out_gen == gen_pipe[(Latency-1)*BOL_GEN_W+:BOL_GEN_W] &&
              out_tag == tag_pipe[(Latency-1)*BOL_EPOCH_TAG_W+:BOL_EPOCH_TAG_W]);
      result_rank : assert (out_rank == expected_rank);
      result_subset : assert (expected_rank == 0 || out_mask == BOL_MASK_W'(expected_mask));
    end
    if (settled && out_valid && out_rank != 0) begin
      result_gain_is_drop :
      assert (out_mask[BOL_MASK_W-1:Weight] == '0 && out_mask != 0 && 6'(bol_rank_gain(
          out_rank
      )) == named_gain && 4'(bol_rank_size(
          out_rank
      )) == 4'($countones(
          out_mask
      )));
    end
  end

  // Points the proof must reach
  always_ff @(posedge clk) begin
    if (settled && out_valid) begin
      result_found : cover (out_rank != 0 && $countones(out_mask) > 1);
      result_none : cover (out_rank == 0 && present_pipe[(Latency-1)*Slots+:Slots] != 0);
    end
  end

endmodule
