// Lane invariant checker

module bol_lane_chk #(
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
    input logic frame_clear,
    input logic round_start,
    input logic idle,
    input logic track_load,
    input logic [MAX_GENS-1:0] round_syndrome,
    input logic [MAX_GENS-1:0] live,
    input logic [MAX_GENS-1:0] score_pos,
    input logic [10:0] pos_weight,
    input logic pos_zero,
    input logic window_on,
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
    input logic epoch_start,
    input logic collector_overflow,
    input logic set_empty,
    input logic [NUM_ENGINES-1:0] sweep_adj_rd_en,
    input logic [NUM_ENGINES*10-1:0] sweep_adj_rd_index,
    input logic commit_adj_rd_en,
    input logic [9:0] commit_adj_rd_index,
    input logic commit_start,
    input logic commit_busy,
    input logic cor_push,
    input logic [5:0] cor_room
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

  localparam int GenW = 10;
  localparam int InFlightW = 8;

  // Shadow of the measured syndrome of the round
  logic [MAX_GENS-1:0] measured_shadow;
  logic shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shadow_valid && !track_busy |-> live == (measured_shadow ^ frame_syndrome))
  else $error("%m: live differs from measured XOR frame syndrome");

  // The frame keeps its value through reset and is unknown until the first
  // clear or round, so the check waits for the shadow
  a_toggle_hits_both :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shadow_valid && !track_load && !frame_clear |=>
      (live ^ $past(
      live
  )) == (frame_syndrome ^ $past(
      frame_syndrome
  )))
  else $error("%m: a toggle changed live and frame syndrome differently");

  a_weight_counts_pos :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shadow_valid && !track_busy |-> pos_weight == $countones(
      score_pos
  ))
  else $error("%m: weight %0d, %0d checks of score +1", pos_weight, $countones(score_pos));

  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !track_busy |-> pos_zero == (pos_weight == '0))
  else $error("%m: pos_zero disagrees with the weight");

  // The toggle pipeline takes one toggle per cycle, as the BP seed drives it,
  // but a load must find the tracker idle and no toggle may overlap a load.
  a_tracker_one_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      track_load |-> !track_busy && !tog_valid)
  else $error("%m: tracker load started while it was busy");

  a_toggle_after_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tog_valid |-> !$past(
      track_load
  ) && !$past(
      track_load, 2
  ))
  else $error("%m: toggle during a tracker load");

  // Invariant 2: every commit lowers the count of checks with score +1 by
  // its gain, and at W = 1 the live weight too
  logic [6:0] chosen_rank;
  logic [4:0] commit_gain;
  logic [10:0] weight_before;
  logic [10:0] live_weight_before;
  logic commit_pending;
  logic toggle_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      commit_pending <= 1'b0;
      toggle_seen <= 1'b0;
    end else begin
      if (sel_done && sel_found) begin
        chosen_rank <= sel_rank;
      end
      if (commit_start) begin
        weight_before <= pos_weight;
        live_weight_before <= 11'($countones(live));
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_start |-> bol_rank_gain(
      chosen_rank
  ) != '0 && !track_busy)
  else $error("%m: commit of rank %0d has no positive gain", chosen_rank);

  a_commit_lowers_weight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_pending && toggle_seen && !tog_valid && !track_busy |->
      pos_weight == weight_before - 11'(commit_gain))
  else
    $error(
        "%m: commit moved the weight from %0d to %0d, gain %0d",
        weight_before,
        pos_weight,
        commit_gain
    );

  // At W = 2 the newer layer alone may gain weight at a commit
  a_commit_lowers_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_pending && toggle_seen && !tog_valid && !track_busy && !window_on |->
      $countones(
      live
  ) == live_weight_before - 11'(commit_gain))
  else
    $error(
        "%m: commit moved the live weight from %0d to %0d, gain %0d",
        live_weight_before,
        $countones(
            live
        ),
        commit_gain
    );

  // Engine results in flight
  logic [InFlightW-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + InFlightW'($countones(engine_in_valid)) -
          InFlightW'($countones(result_valid));
    end
  end

  // Shadow of each generator's adjacent checks
  logic [BOL_ADJ_COUNT_W-1:0] adj_count[MAX_GENS];
  logic [BOL_CHECK_W-1:0] adj_check[MAX_GENS][BOL_MAX_ADJ];

  always_ff @(posedge clk) begin
    if (tbl_clear) begin
      for (int g = 0; g < MAX_GENS; g++) begin
        adj_count[g] <= '0;
      end
    end else if (tbl_wr_valid && tbl_wr_table == BOL_TABLE_GEN && int'(tbl_wr_index) < MAX_GENS) begin
      adj_count[tbl_wr_index] <= tbl_wr_data[BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W];
      for (int k = 0; k < BOL_MAX_ADJ; k++) begin
        adj_check[tbl_wr_index][k] <= tbl_wr_data[BOL_ADJ_SLOT_LSB+k*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
      end
    end
  end

  // Invariant 3: every generator adjacent to a changed check is scored
  // exactly once between selections, and no generator twice. The changed
  // checks are those whose live bit differs from the last selection, or
  // every check of score +1 at the first selection of a round. After a set
  // overflow every generator is scored once.
  // The counts are written only at the engines' generators, and the tables
  // are walked only at a selection, so that the cycles in between cost no
  // walk over every generator.
  logic [1:0] score_count[MAX_GENS];
  logic [MAX_GENS-1:0] live_at_select;
  logic first_select;
  logic overflow_seen;

  function automatic logic [1:0] count_plus(input logic [1:0] count, input int unsigned added);
    return int'(count) + added >= 3 ? 2'd3 : 2'(int'(count) + added);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || sel_start || (round_start && idle)) begin
      for (int g = 0; g < MAX_GENS; g++) begin
        score_count[g] <= 2'd0;
      end
      overflow_seen <= 1'b0;
    end else begin
      // Write each generator once, from the last engine that carries it
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int gen;
        int unsigned added;
        logic later;
        gen   = int'(result_gen[e*GenW+:GenW]);
        added = 0;
        later = 1'b0;
        for (int f = 0; f < NUM_ENGINES; f++) begin
          if (upd_valid[f] && int'(result_gen[f*GenW+:GenW]) == gen) begin
            added++;
            if (f > e) begin
              later = 1'b1;
            end
          end
        end
        if (upd_valid[e] && gen < MAX_GENS && !later) begin
          score_count[gen] <= count_plus(score_count[gen], added);
        end
      end
      if (collector_overflow) begin
        overflow_seen <= 1'b1;
      end
    end
    if (!rst_n || (round_start && idle)) begin
      live_at_select <= '0;
      first_select   <= 1'b1;
    end else if (sel_start) begin
      live_at_select <= live;
      first_select   <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_seen && sel_start) begin
      logic [MAX_GENS-1:0] changed_now;
      changed_now = first_select ? score_pos : live ^ live_at_select;
      for (int g = 0; g < MAX_GENS; g++) begin
        logic adjacent;
        logic fits;
        adjacent = 1'b0;
        for (int k = 0; k < BOL_MAX_ADJ; k++) begin
          if (k < int'(adj_count[g]) && int'(adj_check[g][k]) < MAX_GENS &&
              int'(adj_check[g][k]) < int'(num_checks) && changed_now[adj_check[g][k]]) begin
            adjacent = 1'b1;
          end
        end
        if (g >= int'(num_gens)) begin
          fits = score_count[g] == 2'd0;
        end else if (adjacent || overflow_seen) begin
          fits = score_count[g] == 2'd1;
        end else begin
          fits = score_count[g] <= 2'd1;
        end
        a_scored_once :
        assert (fits)
        else $error("%m: generator %0d scored %0d times before the selection", g, score_count[g]);
      end
    end
  end

  // A selection starts only once every engine result and selector update of
  // the epoch has landed, since the rank counts trail the valid bits by a
  // stage, and no engine starts before the selection ends
  logic selecting;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      selecting <= 1'b0;
    end else if (sel_start) begin
      selecting <= 1'b1;
    end else if (sel_done) begin
      selecting <= 1'b0;
    end
  end

  a_select_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sel_start |-> in_flight == '0 && upd_valid == '0 && engine_in_valid == '0)
  else $error("%m: selection started with %0d engine results in flight", in_flight);

  a_no_score_in_selection :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) selecting |-> engine_in_valid == '0)
  else $error("%m: engine started during a selection");

  // Engines never score on a live bit that a commit is about to toggle
  // Live is stale from the commit start until the tracker applies the
  // toggle, in the cycle after tog_valid.
  logic live_stale;
  logic toggle_applying;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      live_stale <= 1'b0;
      toggle_applying <= 1'b0;
    end else begin
      toggle_applying <= tog_valid;
      if (commit_start) begin
        live_stale <= 1'b1;
      end else if (tog_valid) begin
        live_stale <= 1'b0;
      end
    end
  end

  a_engine_live_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      engine_in_valid != '0 |-> !live_stale && !commit_start && !tog_valid && !toggle_applying)
  else $error("%m: engine started before the commit's toggle reached live");

  // The commit and the collector never read one adjacency bank together
  function automatic logic [2:0] bank_of(input logic [9:0] gen);
    return gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && reset_seen && commit_adj_rd_en) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (sweep_adj_rd_en[e]) begin
          a_readers_apart :
          assert (bank_of(sweep_adj_rd_index[e*GenW+:GenW]) != bank_of(commit_adj_rd_index))
          else
            $error(
                "%m: commit and collector port %0d read bank %0d together",
                e,
                bank_of(
                    commit_adj_rd_index
                )
            );
        end
      end
      a_commit_reads_alone :
      assert (sweep_adj_rd_en == '0)
      else $error("%m: collector read in the commit's adjacency cycle");
    end
  end

  // Round starts only on a clean lane

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) round_start |-> idle)
  else $error("%m: round started while the lane was busy");

  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      round_start && idle |->
      sel_empty && set_empty && !sweep_busy && in_flight == '0 && !track_busy && !commit_busy)
  else $error("%m: round started with state left from the last round");

  // Output room
  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cor_push |-> cor_room != '0)
  else $error("%m: beat pushed into a full output FIFO");

endmodule

bind bol_lane bol_lane_chk #(
    .ENTRY_W(BOL_ENTRY_W),
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .num_gens(num_gens),
    .num_checks(num_checks),
    .tbl_wr_valid(tbl_wr_valid),
    .tbl_wr_table(tbl_wr_table),
    .tbl_wr_index(tbl_wr_index),
    .tbl_wr_data(tbl_wr_data),
    .tbl_clear(tbl_clear),
    .frame_clear(frame_clear),
    .round_start(round_start),
    .idle(idle),
    .track_load(track_load),
    .round_syndrome(round_syndrome),
    .live(live),
    .score_pos(score_pos),
    .pos_weight(pos_weight),
    .pos_zero(pos_zero),
    .window_on(window_on),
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
    .epoch_start(epoch_start),
    .collector_overflow(collector_overflow),
    .set_empty(set_empty),
    .sweep_adj_rd_en(sweep_adj_rd_en),
    .sweep_adj_rd_index(sweep_adj_rd_index),
    .commit_adj_rd_en(commit_adj_rd_en),
    .commit_adj_rd_index(commit_adj_rd_index),
    .commit_start(commit_start),
    .commit_busy(commit_busy),
    .cor_push(cor_push),
    .cor_room(cor_room)
);

// Soft round checker
module bol_lane_soft_chk #(
    parameter integer HAS_SOFT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic round_start,
    input logic idle,
    input logic [1:0] round_kind,
    input logic round_soft_bit,
    input logic round_buffer,
    input logic soft_round,
    input logic soft_valid,
    input logic soft_buffer,
    input logic bp_start,
    input logic class_read,
    input logic class_copy_busy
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

  // Track BP's run from its start to the next round
  logic bp_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bp_running <= 1'b0;
    end else if (round_start && idle) begin
      bp_running <= 1'b0;
    end else if (bp_start) begin
      bp_running <= 1'b1;
    end
  end

  // A hard round or a readout runs with the flag clear
  a_hard_round_flag_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   round_start && idle && !(round_soft_bit && round_kind == BOL_ROUND_DECODE) |=>
                   !soft_round)
  else $error("%m: soft flag set for a hard round or a readout");

  // BP reads the decode slot only in a soft round, after its copy
  a_class_read_in_soft_round :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   class_read |-> soft_round && bp_running)
  else $error("%m: class read outside a soft round");

  a_class_read_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_read |-> !class_copy_busy)
  else $error("%m: class read before the round's copy completed");

  // Cover soft rounds only where they can run
  if (HAS_SOFT != 0) begin : g_soft
    // Hold the buffer of the round in decode
    logic decode_buffer;

    always_ff @(posedge clk) begin
      if (round_start && idle) begin
        decode_buffer <= round_buffer;
      end
    end

    cp_soft_round_decoded :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bp_start && soft_round);

    cp_soft_beat_while_soft_decodes :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        soft_valid && soft_buffer != decode_buffer && soft_round && !idle);
  end

endmodule

bind bol_lane bol_lane_soft_chk #(
    .HAS_SOFT(HAS_SOFT)
) u_lane_soft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .round_start(round_start),
    .idle(idle),
    .round_kind(round_kind),
    .round_soft_bit(round_params[BOL_PRM_SOFT_BIT]),
    .round_buffer(round_buffer),
    .soft_round(soft_round),
    .soft_valid(soft_valid),
    .soft_buffer(soft_buffer),
    .bp_start(bp_start),
    .class_read(class_read),
    .class_copy_busy(class_copy_busy)
);
