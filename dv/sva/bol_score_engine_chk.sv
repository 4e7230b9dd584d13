// Scoring engine checker

module bol_score_engine_chk #(
    parameter integer MAX_GENS   = 1024,
    parameter integer HAS_WINDOW = 1,
    parameter integer LATENCY    = 6
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [9:0] in_gen,
    input logic [1:0] in_tag,
    input logic [296:0] in_adj,
    input logic [MAX_GENS-1:0] score_pos,
    input logic [MAX_GENS-1:0] score_neg,
    input logic out_valid,
    input logic [9:0] out_gen,
    input logic [1:0] out_tag,
    input logic [6:0] out_rank,
    input logic [7:0] out_mask
);

  // Hold the checks off until reset has been seen
  // The block's resets pass through registers, which hold arbitrary values
  // before the first clock edges.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bol_rank_inverse.vh"

  localparam int Subsets = 1 << BOL_MASK_W;

  function automatic int unsigned weight_of();
    return int'(in_adj[0+:BOL_WEIGHT_W]);
  endfunction

  function automatic int unsigned count_of();
    return int'(in_adj[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W]);
  endfunction

  function automatic int unsigned check_of(int slot);
    return int'(in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_CHECK_W]);
  endfunction

  function automatic logic [7:0] mask_of(int slot);
    return in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+BOL_CHECK_W+:BOL_MASK_W];
  endfunction

  // Score of a check: +1, -1 or 0, and without the window +1 or -1
  // A check index past the vectors reads as neither +1 nor -1.
  function automatic int score_of(int unsigned check);
    bit pos = check < MAX_GENS && score_pos[check];
    bit neg = check < MAX_GENS && score_neg[check];
    if (pos) return 1;
    if (HAS_WINDOW == 0 || neg) return -1;
    return 0;
  endfunction

  // Entry that the loader accepts
  // The weight is 1 to 8, the count at most 16, the present checks are
  // distinct, no mask bit lies past the weight, and a qubit lies in at most
  // eight masks. Only such entries are checked.
  function automatic bit entry_legal();
    int unsigned degree[BOL_MAX_WEIGHT];
    if (weight_of() == 0 || weight_of() > BOL_MAX_WEIGHT || count_of() > BOL_MAX_ADJ) return 0;
    for (int position = 0; position < BOL_MAX_WEIGHT; position++) degree[position] = 0;
    for (int slot = 0; slot < int'(count_of()); slot++) begin
      if ((mask_of(slot) >> weight_of()) != 0) return 0;
      for (int other = slot + 1; other < int'(count_of()); other++) begin
        if (check_of(slot) == check_of(other)) return 0;
      end
      for (int position = 0; position < BOL_MAX_WEIGHT; position++) begin
        if (((mask_of(slot) >> position) & 8'd1) != 0) degree[position]++;
      end
    end
    for (int position = 0; position < BOL_MAX_WEIGHT; position++) begin
      if (degree[position] > BOL_MAX_QUBIT_CHECKS) return 0;
    end
    return 1;
  endfunction

  // Gain of a subset: the sum of the scores of the checks it toggles
  function automatic int subset_gain(int subset);
    int gain = 0;
    for (int slot = 0; slot < int'(count_of()); slot++) begin
      if (^(mask_of(slot) & 8'(subset))) gain += score_of(check_of(slot));
    end
    return gain;
  endfunction

  // Rank of a (gain, size) pair: one above the count of feasible pairs that
  // it beats by gain per qubit, then by gain
  function automatic int order_rank(int gain, int size);
    int below = 0;
    if (gain < 1 || gain > BOL_MAX_ADJ || size < 1 || size > BOL_MAX_WEIGHT ||
        gain > BOL_MAX_QUBIT_CHECKS * size)
      return 0;
    for (int other_size = 1; other_size <= BOL_MAX_WEIGHT; other_size++) begin
      for (int other_gain = 1; other_gain <= BOL_MAX_QUBIT_CHECKS * other_size; other_gain++) begin
        if (other_gain > BOL_MAX_ADJ) break;
        if (gain * other_size > other_gain * size ||
            (gain * other_size == other_gain * size && gain > other_gain))
          below++;
      end
    end
    return below + 1;
  endfunction

  // Best subset of each input, by enumeration in ascending mask order
  // A later subset replaces the best only when strictly better: larger gain
  // per qubit, then larger gain, then fewer qubits.
  logic [LATENCY-1:0] legal_pipe;
  logic [LATENCY*10-1:0] gen_pipe;
  logic [LATENCY*2-1:0] tag_pipe;
  logic [LATENCY*8-1:0] mask_pipe;
  logic [LATENCY*7-1:0] rank_pipe;
  logic [LATENCY*Subsets*6-1:0] gain_pipe;

  always_ff @(posedge clk) begin
    logic legal;
    int best_mask;
    int best_gain;
    int best_size;
    logic [Subsets*6-1:0] gains;
    legal = 1'b0;
    best_mask = 0;
    best_gain = 0;
    best_size = 0;
    gains = '0;
    if (in_valid) begin
      legal = entry_legal();
      for (int subset = 1; subset < Subsets; subset++) begin
        int gain;
        int size;
        bit better;
        if ((subset >> weight_of()) != 0) continue;
        gain = subset_gain(subset);
        size = $countones(subset);
        gains[subset*6+:6] = 6'(gain);
        if (gain <= 0) continue;
        if (best_gain == 0) better = 1;
        else if (gain * best_size != best_gain * size) better = gain * best_size > best_gain * size;
        else if (gain != best_gain) better = gain > best_gain;
        else better = size < best_size;
        if (better) begin
          best_mask = subset;
          best_gain = gain;
          best_size = size;
        end
      end
    end
    legal_pipe <= {legal_pipe[LATENCY-2:0], legal};
    gen_pipe   <= {gen_pipe[(LATENCY-1)*10-1:0], in_gen};
    tag_pipe   <= {tag_pipe[(LATENCY-1)*2-1:0], in_tag};
    mask_pipe  <= {mask_pipe[(LATENCY-1)*8-1:0], 8'(best_mask)};
    rank_pipe  <= {rank_pipe[(LATENCY-1)*7-1:0], 7'(order_rank(best_gain, best_size))};
    gain_pipe  <= {gain_pipe[(LATENCY-1)*Subsets*6-1:0], gains};
  end

  wire expected_legal = legal_pipe[LATENCY-1];
  wire [6:0] expected_rank = rank_pipe[(LATENCY-1)*7+:7];
  wire [7:0] expected_mask = mask_pipe[(LATENCY-1)*8+:8];
  wire [5:0] named_gain = gain_pipe[((LATENCY-1)*Subsets+int'(out_mask))*6+:6];

  // No check scores both +1 and -1
  a_scores_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid && HAS_WINDOW != 0 |->
      (score_pos & score_neg) == '0)
  else $error("%m: a check of generator %0d scores both +1 and -1", in_gen);

  // Results at the full latency
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> ##LATENCY out_valid)
  else $error("%m: no result %0d cycles after an input", LATENCY);

  a_result_has_input :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> $past(
      in_valid, LATENCY
  ))
  else $error("%m: result without an input %0d cycles before", LATENCY);

  a_result_names_input :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |->
      out_gen == gen_pipe[(LATENCY-1)*10+:10] && out_tag == tag_pipe[(LATENCY-1)*2+:2])
  else $error("%m: result for generator %0d tag %0d names another input", out_gen, out_tag);

  // Best subset, its rank, and a rank gain equal to the subset gain
  a_result_rank :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && expected_legal |->
      out_rank == expected_rank)
  else $error("%m: generator %0d rank %0d, expected %0d", out_gen, out_rank, expected_rank);

  a_result_subset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && expected_legal &&
      expected_rank != 0 |-> out_mask == expected_mask)
  else $error("%m: generator %0d subset %02x, expected %02x", out_gen, out_mask, expected_mask);

  a_result_gain_is_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && expected_legal &&
      out_rank != 0 |-> out_mask != 0 && 6'(bol_rank_gain(
      out_rank
  )) == named_gain && 4'(bol_rank_size(
      out_rank
  )) == 4'($countones(
      out_mask
  )))
  else
    $error(
        "%m: generator %0d rank %0d does not give the gain %0d of subset %02x",
        out_gen,
        out_rank,
        $signed(
            named_gain
        ),
        out_mask
    );

endmodule

bind bol_score_engine bol_score_engine_chk #(
    .MAX_GENS  (MAX_GENS),
    .HAS_WINDOW(HAS_WINDOW),
    .LATENCY   (LATENCY)
) u_score_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_gen(in_gen),
    .in_tag(in_tag),
    .in_adj(in_adj),
    .score_pos(score_pos),
    .score_neg(score_neg),
    .out_valid(out_valid),
    .out_gen(out_gen),
    .out_tag(out_tag),
    .out_rank(out_rank),
    .out_mask(out_mask)
);
