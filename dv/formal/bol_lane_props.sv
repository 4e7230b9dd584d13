// Lane invariants for formal proof

module bol_lane_props #(
    parameter integer ENTRY_W = 389,
    parameter integer MAX_GENS = 1024,
    parameter integer NUM_ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [10:0] num_gens,
    input logic [10:0] num_checks,
    input logic tbl_wr_valid,
    input logic [1:0] tbl_wr_table,
    input logic [10:0] tbl_wr_index,
    input logic [ENTRY_W-1:0] tbl_wr_data,
    input logic tbl_clear,
    input logic collector_overflow,
    input logic frame_clear,
    input logic round_start,
    input logic idle,
    input logic track_load,
    input logic [MAX_GENS-1:0] round_syndrome,
    input logic [MAX_GENS-1:0] live,
    input logic [10:0] live_weight,
    input logic track_busy,
    input logic [MAX_GENS-1:0] frame_syndrome,
    input logic tog_valid,
    input logic [NUM_ENGINES-1:0] upd_valid,
    input logic [NUM_ENGINES*10-1:0] result_gen,
    input logic sel_start,
    input logic sel_done,
    input logic sel_found,
    input logic [6:0] sel_rank,
    input logic commit_start
);

  `include "bol_defs.vh"
  `include "bol_rank_table.vh"

  localparam integer GenW = 10;

  // Shadow of the measured syndrome and last cycle's syndromes
  reg [MAX_GENS-1:0] measured_shadow;
  reg shadow_valid;
  reg [MAX_GENS-1:0] live_before;
  reg [MAX_GENS-1:0] frame_syndrome_before;
  reg reload_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (frame_clear) begin
      measured_shadow <= {MAX_GENS{1'b0}};
      shadow_valid <= 1'b1;
    end else if (track_load) begin
      measured_shadow <= round_syndrome;
      shadow_valid <= 1'b1;
    end
    live_before <= live;
    frame_syndrome_before <= frame_syndrome;
    reload_before <= !rst_n || frame_clear || track_load;
  end

  // Invariant 1: live equals measured XOR frame syndrome
  always @(posedge clk) begin
    if (rst_n && shadow_valid && !track_busy) begin
      live_matches_frame : assert (live == (measured_shadow ^ frame_syndrome));
      weight_counts_live : assert (live_weight == 11'($countones(live)));
    end
    if (rst_n && !reload_before) begin
      toggle_hits_both : assert ((live ^ live_before) == (frame_syndrome ^ frame_syndrome_before));
    end
  end

  // Commit bookkeeping
  reg [6:0] chosen_rank;
  reg [4:0] commit_gain;
  reg [10:0] weight_before;
  reg commit_pending;
  reg toggle_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      toggle_seen <= 1'b0;
    end else begin
      if (sel_done && sel_found) begin
        chosen_rank <= sel_rank;
      end
      if (commit_start) begin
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
  end

  // Invariant 2: every commit lowers the weight by its positive gain
  always @(posedge clk) begin
    if (rst_n && commit_start) begin
      commit_gain_positive : assert (bol_rank_gain(chosen_rank) != 5'd0);
    end
    if (rst_n && commit_pending && toggle_seen && !tog_valid && !track_busy) begin
      commit_lowers_weight : assert (live_weight == weight_before - {6'd0, commit_gain});
    end
  end

  // Adjacency shadow, one bit per generator and check
  reg [MAX_GENS-1:0] adjacent_checks[MAX_GENS];

  always @(posedge clk) begin : adjacency_store
    integer g;
    integer k;
    reg [BOL_CHECK_W-1:0] check;
    if (tbl_clear) begin
      for (g = 0; g < MAX_GENS; g = g + 1) begin
        adjacent_checks[g] <= {MAX_GENS{1'b0}};
      end
    end else if (tbl_wr_valid && tbl_wr_table == BOL_TABLE_GEN) begin
      for (g = 0; g < MAX_GENS; g = g + 1) begin
        if (tbl_wr_index == g) begin
          adjacent_checks[g] <= {MAX_GENS{1'b0}};
          for (k = 0; k < BOL_MAX_ADJ; k = k + 1) begin
            check = tbl_wr_data[BOL_ADJ_SLOT_LSB+k*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
            if (k < tbl_wr_data[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] && check < MAX_GENS) begin
              adjacent_checks[g][check] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Score counts since the last selection
  reg [1:0] score_count[MAX_GENS];
  reg [1:0] score_count_next[MAX_GENS];
  reg [MAX_GENS-1:0] live_at_select;
  reg overflow_seen;
  reg all_once;
  reg [MAX_GENS-1:0] check_below;

  always @(*) begin : count_next
    integer g;
    integer e;
    for (g = 0; g < MAX_GENS; g = g + 1) begin
      score_count_next[g] = score_count[g];
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        if (upd_valid[e] && result_gen[e*GenW+:GenW] == g && score_count_next[g] != 2'd3) begin
          score_count_next[g] = score_count_next[g] + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin : count_store
    integer g;
    for (g = 0; g < MAX_GENS; g = g + 1) begin
      if (!rst_n || sel_start || (round_start && idle)) begin
        score_count[g] <= 2'd0;
      end else begin
        score_count[g] <= score_count_next[g];
      end
    end
    if (!rst_n || sel_start || (round_start && idle)) begin
      overflow_seen <= 1'b0;
    end else if (collector_overflow) begin
      overflow_seen <= 1'b1;
    end
    if (!rst_n || (round_start && idle)) begin
      live_at_select <= {MAX_GENS{1'b0}};
    end else if (sel_start) begin
      live_at_select <= live;
    end
  end

  // A generator next to a changed check must be scored once, any other at
  // most once, and every one once after a set overflow
  always @(*) begin : count_check
    integer g;
    integer c;
    reg adjacent;
    for (c = 0; c < MAX_GENS; c = c + 1) begin
      check_below[c] = c < num_checks;
    end
    all_once = 1'b1;
    for (g = 0; g < MAX_GENS; g = g + 1) begin
      adjacent = |(adjacent_checks[g] & check_below & (live ^ live_at_select));
      if (g >= num_gens) begin
        if (score_count[g] != 2'd0) begin
          all_once = 1'b0;
        end
      end else if (adjacent || overflow_seen) begin
        if (score_count[g] != 2'd1) begin
          all_once = 1'b0;
        end
      end else if (score_count[g] > 2'd1) begin
        all_once = 1'b0;
      end
    end
  end

  // Invariant 3: every generator next to a changed check scored exactly once
  // between selections
  always @(posedge clk) begin
    if (rst_n && sel_start) begin
      scored_once : assert (all_once);
    end
  end

endmodule

bind bol_lane bol_lane_props #(
    .ENTRY_W(BOL_ENTRY_W),
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES)
) u_lane_props (
    .clk(clk),
    .rst_n(rst_n),
    .num_gens(num_gens),
    .num_checks(num_checks),
    .tbl_wr_valid(tbl_wr_valid),
    .tbl_wr_table(tbl_wr_table),
    .tbl_wr_index(tbl_wr_index),
    .tbl_wr_data(tbl_wr_data),
    .tbl_clear(tbl_clear),
    .collector_overflow(collector_overflow),
    .frame_clear(frame_clear),
    .round_start(round_start),
    .idle(idle),
    .track_load(track_load),
    .round_syndrome(round_syndrome),
    .live(live),
    .live_weight(live_weight),
    .track_busy(track_busy),
    .frame_syndrome(frame_syndrome),
    .tog_valid(tog_valid),
    .upd_valid(upd_valid),
    .result_gen(result_gen),
    .sel_start(sel_start),
    .sel_done(sel_done),
    .sel_found(sel_found),
    .sel_rank(sel_rank),
    .commit_start(commit_start)
);
