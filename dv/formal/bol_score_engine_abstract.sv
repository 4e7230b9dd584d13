// Scoring engine stand-in for the lane proof

// Same ports and latency as the scoring engine, for generators of weight 4.
// The result is worked out in the cycle of the input, from the adjacency
// entry and the score bits of that cycle, and then delayed to the engine's
// latency. The engine's own proof shows that the real engine gives the same
// result for every such entry.
module bol_score_engine (
    clk,
    rst_n,
    in_valid,
    in_gen,
    in_tag,
    in_adj,
    score_pos,
    score_neg,
    out_valid,
    out_gen,
    out_tag,
    out_rank,
    out_mask
);

  parameter integer MAX_GENS = 1024;
  parameter integer HAS_WINDOW = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bol_rank_table.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [BOL_GEN_W-1:0] in_gen;
  input logic [BOL_EPOCH_TAG_W-1:0] in_tag;
  input logic [BOL_ADJ_W-1:0] in_adj;
  input logic [MAX_GENS-1:0] score_pos;
  input logic [MAX_GENS-1:0] score_neg;
  output logic out_valid;
  output logic [BOL_GEN_W-1:0] out_gen;
  output logic [BOL_EPOCH_TAG_W-1:0] out_tag;
  output logic [BOL_RANK_W-1:0] out_rank;
  output logic [BOL_MASK_W-1:0] out_mask;

  localparam integer LATENCY = 6;
  localparam integer WEIGHT = 4;
  localparam integer SUBSETS = 1 << WEIGHT;
  localparam integer ResultW = BOL_RANK_W + BOL_MASK_W;

  // Score bits and mask of every adjacent check
  // A check at both +1 and -1 counts as +1, as in the engine.
  logic [BOL_MAX_ADJ-1:0] slot_pos;
  logic [BOL_MAX_ADJ-1:0] slot_neg;
  logic [BOL_MAX_ADJ*WEIGHT-1:0] slot_mask;
  logic mask_in_weight;

  always_comb begin
    mask_in_weight = 1'b1;
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      logic [BOL_CHECK_W-1:0] check;
      logic [BOL_MASK_W-1:0] mask;
      logic present;
      check = in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
      mask = in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+BOL_CHECK_W+:BOL_MASK_W];
      present = in_adj[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] > BOL_ADJ_COUNT_W'(slot);
      slot_pos[slot] = present && int'(check) < MAX_GENS && score_pos[check];
      slot_neg[slot] = present && (HAS_WINDOW == 0 || (int'(check) < MAX_GENS && score_neg[check]));
      slot_mask[slot*WEIGHT+:WEIGHT] = present ? mask[WEIGHT-1:0] : '0;
      if (present && mask[BOL_MASK_W-1:WEIGHT] != '0) begin
        mask_in_weight = 1'b0;
      end
    end
  end

  // Gain of every subset, and the best by rank, the lower mask on a tie
  logic [BOL_RANK_W-1:0] best_rank;
  logic [BOL_MASK_W-1:0] best_mask;

  always_comb begin
    best_rank = '0;
    best_mask = '0;
    for (int subset = 1; subset < SUBSETS; subset++) begin
      logic signed [BOL_GAIN_W+1:0] gain;
      logic [BOL_RANK_W-1:0] rank;
      gain = '0;
      for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
        if (^(slot_mask[slot*WEIGHT+:WEIGHT] & WEIGHT'(subset))) begin
          if (slot_pos[slot]) begin
            gain = gain + 7'sd1;
          end else if (slot_neg[slot]) begin
            gain = gain - 7'sd1;
          end
        end
      end
      rank = gain > 0 ? bol_rank(BOL_GAIN_W'(gain), BOL_SIZE_W'($countones(subset))) : '0;
      if (rank > best_rank) begin
        best_rank = rank;
        best_mask = BOL_MASK_W'(subset);
      end
    end
  end

  // Delay to the engine's latency
  logic [LATENCY-1:0] valid_pipe;
  logic [BOL_GEN_W-1:0] gen_pipe[LATENCY];
  logic [BOL_EPOCH_TAG_W-1:0] tag_pipe[LATENCY];
  logic [ResultW-1:0] result_pipe[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    gen_pipe[0] <= in_gen;
    tag_pipe[0] <= in_tag;
    result_pipe[0] <= {best_rank, best_mask};
    for (int stage = 1; stage < LATENCY; stage++) begin
      gen_pipe[stage] <= gen_pipe[stage-1];
      tag_pipe[stage] <= tag_pipe[stage-1];
      result_pipe[stage] <= result_pipe[stage-1];
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_gen = gen_pipe[LATENCY-1];
  assign out_tag = tag_pipe[LATENCY-1];
  assign {out_rank, out_mask} = result_pipe[LATENCY-1];

  // Take only entries of weight-4 generators
  always_ff @(posedge clk) begin
    if (rst_n && in_valid) begin
      weight_in_rule : assert (in_adj[0+:BOL_WEIGHT_W] == BOL_WEIGHT_W'(WEIGHT) && mask_in_weight);
    end
  end

endmodule
