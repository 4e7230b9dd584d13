// Best-candidate selector

module bol_selector (
    clk,
    rst_n,
    clear,
    upd_valid,
    upd_gen,
    upd_rank,
    upd_mask,
    sel_start,
    sel_done,
    sel_found,
    sel_gen,
    sel_rank,
    sel_mask,
    empty
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [NUM_ENGINES-1:0] upd_valid;
  input wire [NUM_ENGINES*BOL_GEN_W-1:0] upd_gen;
  input wire [NUM_ENGINES*BOL_RANK_W-1:0] upd_rank;
  input wire [NUM_ENGINES*BOL_MASK_W-1:0] upd_mask;
  input wire sel_start;
  output wire sel_done;
  output wire sel_found;
  output wire [BOL_GEN_W-1:0] sel_gen;
  output wire [BOL_RANK_W-1:0] sel_rank;
  output wire [BOL_MASK_W-1:0] sel_mask;
  output wire empty;

  // sel_done follows sel_start by SELECT_LATENCY cycles. sel_start may come
  // in the cycle after the last update, and no update may arrive from
  // sel_start until the cycle of sel_done.
  localparam integer SELECT_LATENCY = 4;

  // Geometry
  localparam integer TOP_RANK = 120;
  localparam integer RANK_SPAN = 128;
  localparam integer COUNT_W = BOL_NG_W;
  localparam integer DELTA_W = 4;
  localparam integer PAD_GENS = 1 << BOL_GEN_W;
  localparam integer GROUP_SIZE = 16;
  localparam integer GROUP_W = 4;
  localparam integer GROUPS = PAD_GENS / GROUP_SIZE;
  localparam integer GROUP_INDEX_W = BOL_GEN_W - GROUP_W;

  genvar g;
  genvar r;
  genvar i;
  genvar k;

  // Entry store. The masks sit in flops, not behind a RAM wrapper, because
  // up to NUM_ENGINES results write them in one cycle.
  reg [MAX_GENS-1:0] valid_reg;
  reg [MAX_GENS*BOL_RANK_W-1:0] rank_reg;
  reg [MAX_GENS*BOL_MASK_W-1:0] mask_reg;

  // Update pipeline, stage 1
  reg [NUM_ENGINES-1:0] upd_valid_q;
  reg [NUM_ENGINES*BOL_RANK_W-1:0] new_rank_q;
  reg [NUM_ENGINES-1:0] old_valid_q;
  reg [NUM_ENGINES*BOL_RANK_W-1:0] old_rank_q;

  // Occupancy, stage 2
  reg [TOP_RANK*COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] total_reg;
  reg empty_reg;

  // Selection pipeline
  reg [SELECT_LATENCY-1:0] stage_reg;
  reg [BOL_RANK_W-1:0] best_rank_reg;
  reg best_found_reg;
  reg group_found_reg;
  reg [GROUPS-1:0] group_any_reg;
  reg [GROUPS*GROUP_W-1:0] group_index_reg;
  reg [GROUPS*BOL_MASK_W-1:0] group_mask_reg;
  reg [BOL_RANK_W-1:0] group_rank_reg;
  reg sel_found_reg;
  reg [BOL_GEN_W-1:0] sel_gen_reg;
  reg [BOL_RANK_W-1:0] sel_rank_reg;
  reg [BOL_MASK_W-1:0] sel_mask_reg;

  // Pad the store to the full generator index range
  wire [PAD_GENS-1:0] valid_all;
  wire [PAD_GENS*BOL_RANK_W-1:0] rank_all;
  wire [PAD_GENS*BOL_MASK_W-1:0] mask_all;

  generate
    for (g = 0; g < PAD_GENS; g = g + 1) begin : g_pad
      if (g < MAX_GENS) begin : g_real
        assign valid_all[g] = valid_reg[g];
        assign rank_all[g*BOL_RANK_W+:BOL_RANK_W] = rank_reg[g*BOL_RANK_W+:BOL_RANK_W];
        assign mask_all[g*BOL_MASK_W+:BOL_MASK_W] = mask_reg[g*BOL_MASK_W+:BOL_MASK_W];
      end else begin : g_absent
        assign valid_all[g] = 1'b0;
        assign rank_all[g*BOL_RANK_W+:BOL_RANK_W] = {BOL_RANK_W{1'b0}};
        assign mask_all[g*BOL_MASK_W+:BOL_MASK_W] = {BOL_MASK_W{1'b0}};
      end
    end
  endgenerate

  // Write engine results into the store
  generate
    for (g = 0; g < MAX_GENS; g = g + 1) begin : g_entry
      localparam [BOL_GEN_W-1:0] GEN_INDEX = g;
      reg hit;
      reg [BOL_RANK_W-1:0] hit_rank;
      reg [BOL_MASK_W-1:0] hit_mask;

      // Select the engine that carries this generator
      always @(*) begin : p_hit
        integer e;
        hit = 1'b0;
        hit_rank = {BOL_RANK_W{1'b0}};
        hit_mask = {BOL_MASK_W{1'b0}};
        for (e = 0; e < NUM_ENGINES; e = e + 1) begin
          if (upd_valid[e] && upd_gen[e*BOL_GEN_W+:BOL_GEN_W] == GEN_INDEX) begin
            hit = 1'b1;
            hit_rank = hit_rank | upd_rank[e*BOL_RANK_W+:BOL_RANK_W];
            hit_mask = hit_mask | upd_mask[e*BOL_MASK_W+:BOL_MASK_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          valid_reg[g] <= 1'b0;
        end else if (hit) begin
          valid_reg[g] <= |hit_rank;
        end
      end

      always @(posedge clk) begin
        if (hit) begin
          rank_reg[g*BOL_RANK_W+:BOL_RANK_W] <= hit_rank;
          mask_reg[g*BOL_MASK_W+:BOL_MASK_W] <= hit_mask;
        end
      end
    end
  endgenerate

  // Read the entries that the updates replace
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      upd_valid_q <= {NUM_ENGINES{1'b0}};
    end else begin
      upd_valid_q <= upd_valid;
    end
  end

  always @(posedge clk) begin : p_old_entry
    integer e;
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      new_rank_q[e*BOL_RANK_W+:BOL_RANK_W] <= upd_rank[e*BOL_RANK_W+:BOL_RANK_W];
      old_valid_q[e] <= valid_all[upd_gen[e*BOL_GEN_W+:BOL_GEN_W]];
      old_rank_q[e*BOL_RANK_W+:BOL_RANK_W] <=
          rank_all[upd_gen[e*BOL_GEN_W+:BOL_GEN_W]*BOL_RANK_W+:BOL_RANK_W];
    end
  end

  // Move the rank counts
  generate
    for (r = 1; r <= TOP_RANK; r = r + 1) begin : g_bucket
      localparam [BOL_RANK_W-1:0] RANK_VALUE = r;
      reg  [DELTA_W-1:0] enter;
      reg  [DELTA_W-1:0] leave;
      wire [COUNT_W-1:0] count_next;

      always @(*) begin : p_delta
        integer e;
        enter = {DELTA_W{1'b0}};
        leave = {DELTA_W{1'b0}};
        for (e = 0; e < NUM_ENGINES; e = e + 1) begin
          if (upd_valid_q[e] && new_rank_q[e*BOL_RANK_W+:BOL_RANK_W] == RANK_VALUE) begin
            enter = enter + 1'b1;
          end
          if (upd_valid_q[e] && old_valid_q[e] && old_rank_q[e*BOL_RANK_W+:BOL_RANK_W] == RANK_VALUE) begin
            leave = leave + 1'b1;
          end
        end
      end

      assign count_next = count_reg[(r-1)*COUNT_W+:COUNT_W] + {{(COUNT_W-DELTA_W){1'b0}}, enter}
          - {{(COUNT_W-DELTA_W){1'b0}}, leave};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg[(r-1)*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          count_reg[(r-1)*COUNT_W+:COUNT_W] <= count_next;
        end
      end
    end
  endgenerate

  // Track the total for empty
  reg  [DELTA_W-1:0] total_enter;
  reg  [DELTA_W-1:0] total_leave;
  wire [COUNT_W-1:0] total_next;

  always @(*) begin : p_total_delta
    integer e;
    total_enter = {DELTA_W{1'b0}};
    total_leave = {DELTA_W{1'b0}};
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      if (upd_valid_q[e] && |new_rank_q[e*BOL_RANK_W+:BOL_RANK_W]) begin
        total_enter = total_enter + 1'b1;
      end
      if (upd_valid_q[e] && old_valid_q[e]) begin
        total_leave = total_leave + 1'b1;
      end
    end
  end

  assign total_next = total_reg + {{(COUNT_W-DELTA_W){1'b0}}, total_enter}
      - {{(COUNT_W-DELTA_W){1'b0}}, total_leave};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      total_reg <= {COUNT_W{1'b0}};
      empty_reg <= 1'b1;
    end else begin
      total_reg <= total_next;
      empty_reg <= ~|total_next;
    end
  end

  // Stage flags of a selection
  wire pick_stage = stage_reg[0];
  wire match_stage = stage_reg[1];
  wire reduce_stage = stage_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {SELECT_LATENCY{1'b0}};
    end else begin
      stage_reg <= {stage_reg[SELECT_LATENCY-2:0], sel_start};
    end
  end

  // Find the highest non-empty rank
  wire [RANK_SPAN-1:0] occupied;
  wire [RANK_SPAN-1:0] occupied_top;

  assign occupied[0] = 1'b0;

  generate
    for (r = 1; r < RANK_SPAN; r = r + 1) begin : g_occupied
      if (r <= TOP_RANK) begin : g_rank
        assign occupied[r] = |count_reg[(r-1)*COUNT_W+:COUNT_W];
      end else begin : g_spare
        assign occupied[r] = 1'b0;
      end
    end

    for (r = 0; r < RANK_SPAN; r = r + 1) begin : g_top
      if (r == RANK_SPAN - 1) begin : g_last
        assign occupied_top[r] = occupied[r];
      end else begin : g_inner
        assign occupied_top[r] = occupied[r] & ~|occupied[RANK_SPAN-1:r+1];
      end
    end
  endgenerate

  reg [BOL_RANK_W-1:0] best_rank;

  always @(*) begin : p_best_rank
    integer b;
    best_rank = {BOL_RANK_W{1'b0}};
    for (b = 0; b < RANK_SPAN; b = b + 1) begin
      if (occupied_top[b]) begin
        best_rank = best_rank | b[BOL_RANK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      best_found_reg <= 1'b0;
    end else if (pick_stage) begin
      best_found_reg <= |occupied;
    end
  end

  always @(posedge clk) begin
    if (pick_stage) begin
      best_rank_reg <= best_rank;
    end
  end

  // Match the best rank and pick the lowest index in each group
  wire [PAD_GENS-1:0] match;
  wire [GROUPS-1:0] group_any;
  wire [GROUPS*GROUP_W-1:0] group_index;
  wire [GROUPS*BOL_MASK_W-1:0] group_mask;

  generate
    for (g = 0; g < PAD_GENS; g = g + 1) begin : g_match
      assign match[g] = valid_all[g] & (rank_all[g*BOL_RANK_W+:BOL_RANK_W] == best_rank_reg);
    end

    for (k = 0; k < GROUPS; k = k + 1) begin : g_group
      wire [GROUP_SIZE-1:0] member = match[k*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE-1:0] first;
      reg [GROUP_W-1:0] index;
      reg [BOL_MASK_W-1:0] mask;

      for (i = 0; i < GROUP_SIZE; i = i + 1) begin : g_first
        if (i == 0) begin : g_low
          assign first[i] = member[i];
        end else begin : g_high
          assign first[i] = member[i] & ~|member[i-1:0];
        end
      end

      always @(*) begin : p_group_pick
        integer m;
        index = {GROUP_W{1'b0}};
        mask  = {BOL_MASK_W{1'b0}};
        for (m = 0; m < GROUP_SIZE; m = m + 1) begin
          if (first[m]) begin
            index = index | m[GROUP_W-1:0];
            mask  = mask | mask_all[(k*GROUP_SIZE+m)*BOL_MASK_W+:BOL_MASK_W];
          end
        end
      end

      assign group_any[k] = |member;
      assign group_index[k*GROUP_W+:GROUP_W] = index;
      assign group_mask[k*BOL_MASK_W+:BOL_MASK_W] = mask;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      group_found_reg <= 1'b0;
    end else if (match_stage) begin
      group_found_reg <= best_found_reg;
    end
  end

  always @(posedge clk) begin
    if (match_stage) begin
      group_any_reg   <= group_any;
      group_index_reg <= group_index;
      group_mask_reg  <= group_mask;
      group_rank_reg  <= best_rank_reg;
    end
  end

  // Pick the lowest group with a match
  wire [GROUPS-1:0] group_first;
  reg [BOL_GEN_W-1:0] pick_gen;
  reg [BOL_MASK_W-1:0] pick_mask;

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group_first
      if (k == 0) begin : g_low
        assign group_first[k] = group_any_reg[k];
      end else begin : g_high
        assign group_first[k] = group_any_reg[k] & ~|group_any_reg[k-1:0];
      end
    end
  endgenerate

  always @(*) begin : p_pick
    integer n;
    pick_gen  = {BOL_GEN_W{1'b0}};
    pick_mask = {BOL_MASK_W{1'b0}};
    for (n = 0; n < GROUPS; n = n + 1) begin
      if (group_first[n]) begin
        pick_gen  = pick_gen | {n[GROUP_INDEX_W-1:0], group_index_reg[n*GROUP_W+:GROUP_W]};
        pick_mask = pick_mask | group_mask_reg[n*BOL_MASK_W+:BOL_MASK_W];
      end
    end
  end

  // Register the result. A clear during a selection still ends it on time,
  // with sel_found low, so the caller never waits for a lost sel_done.
  always @(posedge clk) begin
    if (!rst_n) begin
      sel_found_reg <= 1'b0;
      sel_gen_reg   <= {BOL_GEN_W{1'b0}};
      sel_rank_reg  <= {BOL_RANK_W{1'b0}};
      sel_mask_reg  <= {BOL_MASK_W{1'b0}};
    end else if (reduce_stage) begin
      if (group_found_reg && !clear) begin
        sel_found_reg <= 1'b1;
        sel_gen_reg   <= pick_gen;
        sel_rank_reg  <= group_rank_reg;
        sel_mask_reg  <= pick_mask;
      end else begin
        sel_found_reg <= 1'b0;
        sel_gen_reg   <= {BOL_GEN_W{1'b0}};
        sel_rank_reg  <= {BOL_RANK_W{1'b0}};
        sel_mask_reg  <= {BOL_MASK_W{1'b0}};
      end
    end
  end

  assign sel_done = stage_reg[SELECT_LATENCY-1];
  assign sel_found = sel_found_reg;
  assign sel_gen = sel_gen_reg;
  assign sel_rank = sel_rank_reg;
  assign sel_mask = sel_mask_reg;
  assign empty = empty_reg;

endmodule
