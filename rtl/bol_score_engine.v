// Subset scoring engine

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

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bol_rank_table.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [BOL_GEN_W-1:0] in_gen;
  input wire [BOL_EPOCH_TAG_W-1:0] in_tag;
  input wire [BOL_ADJ_W-1:0] in_adj;
  input wire [MAX_GENS-1:0] score_pos;
  // Not read when the window is built out, since every check then scores +1
  // or -1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MAX_GENS-1:0] score_neg;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire out_valid;
  output wire [BOL_GEN_W-1:0] out_gen;
  output wire [BOL_EPOCH_TAG_W-1:0] out_tag;
  output wire [BOL_RANK_W-1:0] out_rank;
  output wire [BOL_MASK_W-1:0] out_mask;

  localparam integer LATENCY = 6;

  // Pipeline geometry
  localparam integer CHECK_SPACE = 1 << BOL_CHECK_W;
  localparam integer SLOTS = BOL_MAX_ADJ;
  localparam integer HALF_W = BOL_MASK_W / 2;
  localparam integer HALVES = 1 << HALF_W;
  localparam integer SUBSET_SPACE = 1 << BOL_MASK_W;
  localparam integer LOCAL_W = BOL_GAIN_W;
  localparam integer NODE_W = 2;
  localparam integer ARITY = 1 << NODE_W;
  localparam integer GROUPS = SUBSET_SPACE / (ARITY * ARITY);
  localparam integer LEVEL1_NODES = SUBSET_SPACE / ARITY;
  localparam integer GROUP_INDEX_W = 2 * NODE_W;
  localparam integer TOP_INDEX_W = 3 * NODE_W;

  // Subset size
  function automatic integer subset_size;
    input integer members;
    integer bit_index;
    begin
      subset_size = 0;
      for (bit_index = 0; bit_index < BOL_MASK_W; bit_index = bit_index + 1) begin
        subset_size = subset_size + ((members >> bit_index) & 1);
      end
    end
  endfunction

  // Lowest weight that holds a subset
  function automatic integer subset_reach;
    input integer members;
    integer bit_index;
    begin
      subset_reach = 0;
      for (bit_index = 0; bit_index < BOL_MASK_W; bit_index = bit_index + 1) begin
        if (((members >> bit_index) & 1) != 0) begin
          subset_reach = bit_index + 1;
        end
      end
    end
  endfunction

  // Count ones of 16 bits as an adder tree
  function automatic [LOCAL_W-1:0] count_ones;
    input [SLOTS-1:0] bits;
    reg [15:0] pairs;
    reg [11:0] quads;
    reg [7:0] octets;
    integer position;
    begin
      for (position = 0; position < 8; position = position + 1) begin
        pairs[2*position+:2] = {1'b0, bits[2*position]} + {1'b0, bits[2*position+1]};
      end
      for (position = 0; position < 4; position = position + 1) begin
        quads[3*position+:3] = {1'b0, pairs[4*position+:2]} + {1'b0, pairs[4*position+2+:2]};
      end
      for (position = 0; position < 2; position = position + 1) begin
        octets[4*position+:4] = {1'b0, quads[6*position+:3]} + {1'b0, quads[6*position+3+:3]};
      end
      count_ones = {1'b0, octets[3:0]} + {1'b0, octets[7:4]};
    end
  endfunction

  // Pick the best of four ranks, the lower position on a tie
  function automatic [NODE_W-1:0] best_of_four;
    input [ARITY*BOL_RANK_W-1:0] ranks;
    reg [BOL_RANK_W-1:0] rank0;
    reg [BOL_RANK_W-1:0] rank1;
    reg [BOL_RANK_W-1:0] rank2;
    reg [BOL_RANK_W-1:0] rank3;
    begin
      rank0 = ranks[0*BOL_RANK_W+:BOL_RANK_W];
      rank1 = ranks[1*BOL_RANK_W+:BOL_RANK_W];
      rank2 = ranks[2*BOL_RANK_W+:BOL_RANK_W];
      rank3 = ranks[3*BOL_RANK_W+:BOL_RANK_W];
      if (rank0 >= rank1 && rank0 >= rank2 && rank0 >= rank3) begin
        best_of_four = 2'd0;
      end else if (rank1 >= rank2 && rank1 >= rank3) begin
        best_of_four = 2'd1;
      end else if (rank2 >= rank3) begin
        best_of_four = 2'd2;
      end else begin
        best_of_four = 2'd3;
      end
    end
  endfunction

  // Valid, generator and tag pipes
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY*BOL_GEN_W-1:0] gen_pipe_reg;
  reg [LATENCY*BOL_EPOCH_TAG_W-1:0] tag_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    gen_pipe_reg <= {gen_pipe_reg[(LATENCY-1)*BOL_GEN_W-1:0], in_gen};
    tag_pipe_reg <= {tag_pipe_reg[(LATENCY-1)*BOL_EPOCH_TAG_W-1:0], in_tag};
  end

  // Weight pipe
  reg [BOL_WEIGHT_W-1:0] gather_weight_reg;
  reg [BOL_WEIGHT_W-1:0] half_weight_reg;
  reg [BOL_WEIGHT_W-1:0] count_weight_reg;

  always @(posedge clk) begin
    gather_weight_reg <= in_adj[0+:BOL_WEIGHT_W];
    half_weight_reg   <= gather_weight_reg;
    count_weight_reg  <= half_weight_reg;
  end

  // Gather adjacent scores (stage 1)

  // Pad the +1 vector so that any check index selects a defined bit
  wire [CHECK_SPACE-1:0] pos_padded;

  generate
    if (MAX_GENS < CHECK_SPACE) begin : g_live_pad
      assign pos_padded = {{(CHECK_SPACE - MAX_GENS) {1'b0}}, score_pos};
    end else begin : g_live_full
      assign pos_padded = score_pos[CHECK_SPACE-1:0];
    end
  endgenerate

  wire [BOL_ADJ_COUNT_W-1:0] in_count = in_adj[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W];
  wire [SLOTS-1:0] gather_pos_next;
  wire [SLOTS*BOL_MASK_W-1:0] gather_mask_next;
  reg [SLOTS-1:0] gather_pos_reg;
  reg [SLOTS*BOL_MASK_W-1:0] gather_mask_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_gather
      wire [BOL_ADJ_SLOT_W-1:0] entry = in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_ADJ_SLOT_W];
      wire [BOL_CHECK_W-1:0] check = entry[0+:BOL_CHECK_W];
      wire [BOL_MASK_W-1:0] mask = entry[BOL_CHECK_W+:BOL_MASK_W];
      wire present = in_count > slot;

      assign gather_pos_next[slot] = present & pos_padded[check];
      assign gather_mask_next[slot*BOL_MASK_W+:BOL_MASK_W] = present ? mask : {BOL_MASK_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    gather_pos_reg  <= gather_pos_next;
    gather_mask_reg <= gather_mask_next;
  end

  // Gather the -1 bits and mark the checks that score +1 or -1
  wire [SLOTS-1:0] slot_care;

  generate
    if (HAS_WINDOW != 0) begin : g_window
      wire [CHECK_SPACE-1:0] neg_padded;
      wire [SLOTS-1:0] gather_neg_next;
      reg [SLOTS-1:0] gather_neg_reg;

      if (MAX_GENS < CHECK_SPACE) begin : g_neg_pad
        assign neg_padded = {{(CHECK_SPACE - MAX_GENS) {1'b0}}, score_neg};
      end else begin : g_neg_full
        assign neg_padded = score_neg[CHECK_SPACE-1:0];
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_neg
        wire [BOL_CHECK_W-1:0] check = in_adj[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
        wire present = in_count > slot;

        assign gather_neg_next[slot] = present & neg_padded[check];
      end

      always @(posedge clk) begin
        gather_neg_reg <= gather_neg_next;
      end

      assign slot_care = gather_pos_reg | gather_neg_reg;
    end else begin : g_single
      assign slot_care = {SLOTS{1'b1}};
    end
  endgenerate

  // Build half-subset syndromes (stage 2)

  // Drop the masks of checks with score 0, so that a toggle of such a check
  // neither adds to nor takes from the new local weight
  wire [SLOTS*BOL_MASK_W-1:0] scored_mask;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_care
      assign scored_mask[slot*BOL_MASK_W+:BOL_MASK_W] =
          gather_mask_reg[slot*BOL_MASK_W+:BOL_MASK_W] & {BOL_MASK_W{slot_care[slot]}};
    end
  endgenerate

  // Fold the +1 bits into the low halves to leave one XOR per subset
  wire [HALVES*SLOTS-1:0] low_syndrome_next;
  wire [HALVES*SLOTS-1:0] high_change_next;
  reg [HALVES*SLOTS-1:0] low_syndrome_reg;
  reg [HALVES*SLOTS-1:0] high_change_reg;
  reg [LOCAL_W-1:0] half_old_weight_reg;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire [HALF_W-1:0] low_mask = scored_mask[slot*BOL_MASK_W+:HALF_W];
        wire [HALF_W-1:0] high_mask = scored_mask[slot*BOL_MASK_W+HALF_W+:HALF_W];
        wire [HALF_W-1:0] half_subset = half;

        assign low_syndrome_next[half*SLOTS+slot] = gather_pos_reg[slot] ^ (^(low_mask & half_subset));
        assign high_change_next[half*SLOTS+slot] = ^(high_mask & half_subset);
      end
    end
  endgenerate

  always @(posedge clk) begin
    low_syndrome_reg <= low_syndrome_next;
    high_change_reg <= high_change_next;
    half_old_weight_reg <= count_ones(gather_pos_reg);
  end

  // Count new local weights (stage 3)

  wire [SUBSET_SPACE*LOCAL_W-1:LOCAL_W] new_weight_next;
  reg [SUBSET_SPACE*LOCAL_W-1:LOCAL_W] new_weight_reg;
  reg [LOCAL_W-1:0] count_old_weight_reg;

  genvar subset;
  generate
    for (subset = 1; subset < SUBSET_SPACE; subset = subset + 1) begin : g_count
      localparam integer LOW = subset % HALVES;
      localparam integer HIGH = subset / HALVES;
      wire [SLOTS-1:0] syndrome =
          low_syndrome_reg[LOW*SLOTS+:SLOTS] ^ high_change_reg[HIGH*SLOTS+:SLOTS];

      assign new_weight_next[subset*LOCAL_W+:LOCAL_W] = count_ones(syndrome);
    end
  endgenerate

  always @(posedge clk) begin
    new_weight_reg <= new_weight_next;
    count_old_weight_reg <= half_old_weight_reg;
  end

  // Rank each subset by its gain (stage 4)

  wire [SUBSET_SPACE*BOL_RANK_W-1:0] rank_next;
  reg  [SUBSET_SPACE*BOL_RANK_W-1:0] rank_reg;

  // Tie the empty subset to rank 0
  assign rank_next[0+:BOL_RANK_W] = {BOL_RANK_W{1'b0}};

  generate
    for (subset = 1; subset < SUBSET_SPACE; subset = subset + 1) begin : g_rank
      localparam integer SIZE = subset_size(subset);
      localparam integer REACH = subset_reach(subset);
      wire [BOL_SIZE_W-1:0] size = SIZE[BOL_SIZE_W-1:0];
      wire [BOL_WEIGHT_W-1:0] reach = REACH[BOL_WEIGHT_W-1:0];
      wire [LOCAL_W:0] gain = {1'b0, count_old_weight_reg} - {1'b0, new_weight_reg[subset*LOCAL_W+:LOCAL_W]};
      wire usable = count_weight_reg >= reach && !gain[LOCAL_W];

      assign rank_next[subset*BOL_RANK_W+:BOL_RANK_W] = usable ? bol_rank(
          gain[BOL_GAIN_W-1:0], size
      ) : {BOL_RANK_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    rank_reg <= rank_next;
  end

  // Reduce 256 subsets to 16 groups (stage 5)

  wire [LEVEL1_NODES*BOL_RANK_W-1:0] level1_rank;
  wire [LEVEL1_NODES*NODE_W-1:0] level1_index;
  wire [GROUPS*BOL_RANK_W-1:0] group_rank_next;
  wire [GROUPS*GROUP_INDEX_W-1:0] group_index_next;
  reg [GROUPS*BOL_RANK_W-1:0] group_rank_reg;
  reg [GROUPS*GROUP_INDEX_W-1:0] group_index_reg;

  genvar node;
  generate
    for (node = 0; node < LEVEL1_NODES; node = node + 1) begin : g_level1
      wire [ARITY*BOL_RANK_W-1:0] child_rank = rank_reg[node*ARITY*BOL_RANK_W+:ARITY*BOL_RANK_W];
      wire [NODE_W-1:0] pick = best_of_four(child_rank);

      assign level1_index[node*NODE_W+:NODE_W] = pick;
      assign level1_rank[node*BOL_RANK_W+:BOL_RANK_W] = child_rank[pick*BOL_RANK_W+:BOL_RANK_W];
    end

    for (node = 0; node < GROUPS; node = node + 1) begin : g_level2
      wire [ARITY*BOL_RANK_W-1:0] child_rank = level1_rank[node*ARITY*BOL_RANK_W+:ARITY*BOL_RANK_W];
      wire [ARITY*NODE_W-1:0] child_index = level1_index[node*ARITY*NODE_W+:ARITY*NODE_W];
      wire [NODE_W-1:0] pick = best_of_four(child_rank);

      assign group_index_next[node*GROUP_INDEX_W+:GROUP_INDEX_W] = {
        pick, child_index[pick*NODE_W+:NODE_W]
      };
      assign group_rank_next[node*BOL_RANK_W+:BOL_RANK_W] = child_rank[pick*BOL_RANK_W+:BOL_RANK_W];
    end
  endgenerate

  always @(posedge clk) begin
    group_rank_reg  <= group_rank_next;
    group_index_reg <= group_index_next;
  end

  // Reduce 16 groups to the best subset (stage 6)

  wire [ARITY*BOL_RANK_W-1:0] level3_rank;
  wire [ARITY*TOP_INDEX_W-1:0] level3_index;
  wire [NODE_W-1:0] top_pick;
  reg [BOL_RANK_W-1:0] out_rank_reg;
  reg [BOL_MASK_W-1:0] out_mask_reg;

  generate
    for (node = 0; node < ARITY; node = node + 1) begin : g_level3
      wire [ARITY*BOL_RANK_W-1:0] child_rank = group_rank_reg[node*ARITY*BOL_RANK_W+:ARITY*BOL_RANK_W];
      wire [ARITY*GROUP_INDEX_W-1:0] child_index =
          group_index_reg[node*ARITY*GROUP_INDEX_W+:ARITY*GROUP_INDEX_W];
      wire [NODE_W-1:0] pick = best_of_four(child_rank);

      assign level3_index[node*TOP_INDEX_W+:TOP_INDEX_W] = {
        pick, child_index[pick*GROUP_INDEX_W+:GROUP_INDEX_W]
      };
      assign level3_rank[node*BOL_RANK_W+:BOL_RANK_W] = child_rank[pick*BOL_RANK_W+:BOL_RANK_W];
    end
  endgenerate

  assign top_pick = best_of_four(level3_rank);

  always @(posedge clk) begin
    out_rank_reg <= level3_rank[top_pick*BOL_RANK_W+:BOL_RANK_W];
    out_mask_reg <= {top_pick, level3_index[top_pick*TOP_INDEX_W+:TOP_INDEX_W]};
  end

  assign out_valid = valid_pipe_reg[LATENCY-1];
  assign out_gen   = gen_pipe_reg[(LATENCY-1)*BOL_GEN_W+:BOL_GEN_W];
  assign out_tag   = tag_pipe_reg[(LATENCY-1)*BOL_EPOCH_TAG_W+:BOL_EPOCH_TAG_W];
  assign out_rank  = out_rank_reg;
  assign out_mask  = out_mask_reg;

endmodule
