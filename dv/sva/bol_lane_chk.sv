// Lane invariant checker

module bol_lane_chk #(
    parameter integer MAX_GENS = 1024,
    parameter integer NUM_ENGINES = 4,
    parameter integer LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [10:0] num_gens,
    input logic frame_clear,
    input logic round_start,
    input logic idle,
    input logic track_load,
    input logic [MAX_GENS-1:0] round_syndrome,
    input logic [MAX_GENS-1:0] live,
    input logic [10:0] live_weight,
    input logic live_zero,
    input logic track_busy,
    input logic [MAX_GENS-1:0] frame_syndrome,
    input logic tog_valid,
    input logic [NUM_ENGINES-1:0] engine_in_valid,
    input logic [NUM_ENGINES-1:0] result_valid,
    input logic [NUM_ENGINES-1:0] upd_valid,
    input logic [NUM_ENGINES*10-1:0] result_gen,
    input logic sel_empty,
    input logic sel_start,
    input logic sel_done,
    input logic sel_found,
    input logic [6:0] sel_rank,
    input logic sweep_busy,
    input logic commit_start,
    input logic commit_busy,
    input logic cor_push,
    input logic [5:0] cor_room
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bol_rank_table.vh"

  localparam int GenW = 10;
  localparam int InFlightW = 8;

  // Shadow of the measured syndrome of the round
  logic [MAX_GENS-1:0] measured_shadow;
  logic shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (frame_clear) begin
      measured_shadow <= '0;
      shadow_valid <= 1'b1;
    end else if (track_load) begin
      measured_shadow <= round_syndrome;
      shadow_valid <= 1'b1;
    end
  end

  // Invariant 1: live equals measured XOR frame syndrome
  a_live_matches_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !track_busy |-> live == (measured_shadow ^ frame_syndrome))
  else $error("lane %0d: live differs from measured XOR frame syndrome", LANE);

  // The frame keeps its value through reset and is unknown until the first
  // clear or round, so the check waits for the shadow
  a_toggle_hits_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !track_load && !frame_clear |=>
      (live ^ $past(
      live
  )) == (frame_syndrome ^ $past(
      frame_syndrome
  )))
  else $error("lane %0d: a toggle changed live and frame syndrome differently", LANE);

  a_weight_counts_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !track_busy |-> live_weight == $countones(
      live
  ))
  else $error("lane %0d: live weight %0d, live has %0d ones", LANE, live_weight, $countones(live));

  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_busy |-> live_zero == (live_weight == '0))
  else $error("lane %0d: live_zero disagrees with the weight", LANE);

  // The toggle pipeline takes one toggle per cycle, as the BP seed drives it,
  // but a load must find the tracker idle and no toggle may overlap a load.
  a_tracker_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_load |-> !track_busy && !tog_valid)
  else $error("lane %0d: tracker load started while it was busy", LANE);

  a_toggle_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      tog_valid |-> !$past(track_load) && !$past(track_load, 2))
  else $error("lane %0d: toggle during a tracker load", LANE);

  // Invariant 2: every commit lowers the weight by its gain
  logic [6:0] chosen_rank;
  logic [4:0] commit_gain;
  logic [10:0] weight_before;
  logic commit_pending;
  logic toggle_seen;

  always_ff @(posedge clk) begin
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

  a_commit_gain_positive :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> bol_rank_gain(
      chosen_rank
  ) != '0 && !track_busy)
  else $error("lane %0d: commit of rank %0d has no positive gain", LANE, chosen_rank);

  a_commit_lowers_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && toggle_seen && !tog_valid && !track_busy |->
      live_weight == weight_before - 11'(commit_gain))
  else
    $error(
        "lane %0d: commit moved the weight from %0d to %0d, gain %0d",
        LANE,
        weight_before,
        live_weight,
        commit_gain
    );

  // Invariant 3: every generator scored exactly once between selections
  logic [1:0] score_count[MAX_GENS];
  logic [1:0] score_count_next[MAX_GENS];
  logic all_once;
  int first_miss;

  always_comb begin
    score_count_next = score_count;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int gen;
      gen = int'(result_gen[e*GenW+:GenW]);
      if (upd_valid[e] && gen < MAX_GENS && score_count_next[gen] != 2'd3) begin
        score_count_next[gen] = score_count_next[gen] + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sel_start || (round_start && idle)) begin
      for (int g = 0; g < MAX_GENS; g++) begin
        score_count[g] <= 2'd0;
      end
    end else begin
      score_count <= score_count_next;
    end
  end

  always_comb begin
    all_once   = 1'b1;
    first_miss = -1;
    for (int g = 0; g < MAX_GENS; g++) begin
      if (score_count[g] != ((g < int'(num_gens)) ? 2'd1 : 2'd0)) begin
        all_once = 1'b0;
        if (first_miss < 0) begin
          first_miss = g;
        end
      end
    end
  end

  a_scored_once :
  assert property (@(posedge clk) disable iff (!rst_n) sel_start |-> all_once)
  else
    $error(
        "lane %0d: generator %0d scored %0d times before the selection",
        LANE,
        first_miss,
        score_count[first_miss]
    );

  // Round starts only on a clean lane
  logic [InFlightW-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + InFlightW'($countones(engine_in_valid)) -
          InFlightW'($countones(result_valid));
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> idle)
  else $error("lane %0d: round started while the lane was busy", LANE);

  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start && idle |->
      sel_empty && !sweep_busy && in_flight == '0 && !track_busy && !commit_busy)
  else $error("lane %0d: round started with state left from the last round", LANE);

  // Output room
  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) cor_push |-> cor_room != '0)
  else $error("lane %0d: beat pushed into a full output FIFO", LANE);

endmodule

bind bol_lane bol_lane_chk #(
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES),
    .LANE(LANE)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .num_gens(num_gens),
    .frame_clear(frame_clear),
    .round_start(round_start),
    .idle(idle),
    .track_load(track_load),
    .round_syndrome(round_syndrome),
    .live(live),
    .live_weight(live_weight),
    .live_zero(live_zero),
    .track_busy(track_busy),
    .frame_syndrome(frame_syndrome),
    .tog_valid(tog_valid),
    .engine_in_valid(engine_in_valid),
    .result_valid(result_valid),
    .upd_valid(upd_valid),
    .result_gen(result_gen),
    .sel_empty(sel_empty),
    .sel_start(sel_start),
    .sel_done(sel_done),
    .sel_found(sel_found),
    .sel_rank(sel_rank),
    .sweep_busy(sweep_busy),
    .commit_start(commit_start),
    .commit_busy(commit_busy),
    .cor_push(cor_push),
    .cor_room(cor_room)
);
