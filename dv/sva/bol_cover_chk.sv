// Functional cover points

// Round ends and deadline cuts
module bol_term_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic zero_at_load,
    input logic flip_cap_at_load,
    input logic deadline_at_load,
    input logic deadline_in_scoring,
    input logic deadline_after_selection,
    input logic deadline_waiting_for_room,
    input logic deadline_during_commit,
    input logic converged_no_candidate,
    input logic converged_after_commit,
    input logic flip_cap_after_commit,
    input logic commit_waits_for_room,
    input logic status_waits_for_room,
    input logic commit_at_exact_room,
    input logic commit_one_short,
    input logic status_at_last_entry,
    input logic framing_round,
    input logic no_code_round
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

  cp_zero_syndrome :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) zero_at_load);

  cp_flip_cap_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) flip_cap_at_load);

  cp_deadline_before_start :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_at_load);

  cp_deadline_in_scoring :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_in_scoring);

  cp_deadline_after_selection :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_after_selection);

  cp_deadline_waiting_for_room :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_waiting_for_room);

  // The commit in flight must finish before the lane stops
  cp_deadline_during_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_during_commit);

  cp_converged_no_candidate :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) converged_no_candidate);

  cp_converged_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) converged_after_commit);

  cp_flip_cap_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) flip_cap_after_commit);

  cp_commit_waits_for_room :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_waits_for_room);

  cp_status_waits_for_room :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) status_waits_for_room);

  // Output credits at the edge of the FIFO
  cp_commit_at_exact_room :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_at_exact_room);

  cp_commit_one_short :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_one_short);

  cp_status_at_last_entry :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) status_at_last_entry);

  cp_framing_round :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) framing_round);

  cp_no_code_round :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) no_code_round);

endmodule

bind bol_term_ctrl bol_term_cover_chk u_term_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .zero_at_load(state_reg == STATE_LOAD && !track_busy && track_zero),
    .flip_cap_at_load(state_reg == STATE_LOAD && !track_busy && !track_zero && !bp_on_reg &&
                      flip_cap_reg == '0),
    .deadline_at_load(state_reg == STATE_LOAD && !track_busy && !track_zero && !bp_on_reg &&
                      flip_cap_reg != '0 && expired_reg),
    .deadline_in_scoring(state_reg == STATE_SCORE && expired_reg),
    .deadline_after_selection(state_reg == STATE_CHOOSE && sel_done && sel_found && expired_reg),
    .deadline_waiting_for_room(state_reg == STATE_ROOM && expired_reg),
    .deadline_during_commit(state_reg == STATE_APPLY && commit_settled && expired_reg &&
                            !track_zero && flips_plus_one != flip_cap_reg),
    .converged_no_candidate(state_reg == STATE_CHOOSE && sel_done && !expired_reg && !sel_found),
    .converged_after_commit(state_reg == STATE_APPLY && commit_settled && track_zero),
    .flip_cap_after_commit(state_reg == STATE_APPLY && commit_settled && !track_zero &&
                           flips_plus_one == flip_cap_reg),
    .commit_waits_for_room(state_reg == STATE_ROOM && !expired_reg && cor_room < room_needed_reg),
    .status_waits_for_room(state_reg == STATE_STATUS && cor_room == '0),
    .commit_at_exact_room(state_reg == STATE_COMMIT && cor_room == room_needed_reg),
    .commit_one_short(state_reg == STATE_ROOM && !expired_reg && cor_room + 1'b1 == room_needed_reg),
    .status_at_last_entry(status_fire && cor_room == BOL_COR_ROOM_W'(1)),
    .framing_round(state_reg == STATE_IDLE && round_accept && round_kind == BOL_ROUND_FRAMING),
    .no_code_round(state_reg == STATE_IDLE && round_accept && round_kind == BOL_ROUND_NO_CODE)
);

// Epochs and the hash set
module bol_lane_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic epoch_start,
    input logic epoch_first,
    input logic collector_overflow,
    input logic commit_start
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

  logic first_epoch;

  // Note whether the running epoch is the first of its round
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      first_epoch <= 1'b1;
    end else if (epoch_start) begin
      first_epoch <= epoch_first;
    end
  end

  cp_hash_set_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) collector_overflow);

  cp_sweep_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      collector_overflow && !(epoch_start ? epoch_first : first_epoch));

  cp_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_start);

endmodule

bind bol_lane bol_lane_cover_chk u_lane_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_start(epoch_start),
    .epoch_first(epoch_first),
    .collector_overflow(collector_overflow),
    .commit_start(commit_start)
);

// Rounds decoded at W = 2
module bol_window_cover_chk #(
    parameter integer MAX_GENS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic frame_clear,
    input logic track_load,
    input logic track_window,
    input logic readout_load,
    input logic track_busy,
    input logic window_on,
    input logic pos_zero,
    input logic [MAX_GENS-1:0] score_pos,
    input logic [MAX_GENS-1:0] score_neg,
    input logic commit_start,
    input logic seed_toggle,
    input logic deadline_stop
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

  logic cleared;
  logic loading;

  // Note a clear with no load since, and a load whose weight is not in yet
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      cleared <= 1'b0;
      loading <= 1'b0;
    end else begin
      if (frame_clear) begin
        cleared <= 1'b1;
      end else if (track_load) begin
        cleared <= 1'b0;
      end
      if (track_load) begin
        loading <= 1'b1;
      end else if (!track_busy) begin
        loading <= 1'b0;
      end
    end
  end

  wire one_layer_left = (~score_pos & ~score_neg) != '0;

  cp_window_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_start && window_on);

  // The zero fast path while some check is set in one layer only
  cp_window_zero_one_layer :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      loading && !track_load && !track_busy && window_on && pos_zero && one_layer_left);

  cp_window_first_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) track_load && track_window && cleared);

  cp_window_bp_seed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) seed_toggle && window_on);

  cp_window_deadline_stop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) deadline_stop && window_on);

  cp_window_then_readout :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) readout_load && window_on);

endmodule

bind bol_lane bol_window_cover_chk #(
    .MAX_GENS(MAX_GENS)
) u_window_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_clear(frame_clear),
    .track_load(track_load),
    .track_window(track_window),
    .readout_load(track_load && round_kind == BOL_ROUND_READOUT),
    .track_busy(track_busy),
    .window_on(window_on),
    .pos_zero(pos_zero),
    .score_pos(score_pos),
    .score_neg(score_neg),
    .commit_start(commit_start),
    .seed_toggle(bp_tog_valid),
    .deadline_stop(ev_deadline_stop)
);

// Ties in the selector
module bol_selector_cover_chk #(
    parameter integer MAX_GENS = 1024,
    parameter integer RANK_W   = 7
) (
    input logic clk,
    input logic rst_n,
    input logic sel_done,
    input logic sel_found,
    input logic [RANK_W-1:0] sel_rank,
    input logic [MAX_GENS-1:0] valid,
    input logic [MAX_GENS*RANK_W-1:0] rank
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

  int best_count;

  // Count the held generators at the selected rank
  always_comb begin
    best_count = 0;
    for (int g = 0; g < MAX_GENS; g++) begin
      if (valid[g] && rank[g*RANK_W+:RANK_W] == sel_rank) begin
        best_count++;
      end
    end
  end

  cp_tie_across_generators :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_done && sel_found && best_count > 1);

endmodule

bind bol_selector bol_selector_cover_chk #(
    .MAX_GENS(MAX_GENS),
    .RANK_W  (BOL_RANK_W)
) u_selector_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sel_done(sel_done),
    .sel_found(sel_found),
    .sel_rank(sel_rank),
    .valid(valid_reg),
    .rank(rank_reg)
);

// Host requests that meet a round
module bol_host_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic load_request_in_round,
    input logic load_request_in_commit,
    input logic load_request_in_load,
    input logic frame_clear_in_round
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

  cp_load_request_in_round :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) load_request_in_round);

  cp_load_request_in_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) load_request_in_commit);

  cp_load_request_in_load :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) load_request_in_load);

  cp_frame_clear_in_round :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_clear_in_round);

endmodule

bind bol_host_regs_control bol_host_cover_chk u_host_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .load_request_in_round(state_reg == STATE_IDLE && do_load_request && !quiet),
    .load_request_in_commit(state_reg == STATE_COMMITTING && do_load_request),
    .load_request_in_load(state_reg == STATE_LOAD_MODE && do_load_request),
    .frame_clear_in_round(state_reg == STATE_IDLE && !do_load_request && do_frame_clear && !quiet)
);

// Stream corners at the ports
module bol_top_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic syn_valid,
    input logic syn_ready,
    input logic syn_last,
    input logic cor_valid,
    input logic cor_ready,
    input logic overrun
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

  logic in_frame;

  // Track the frame boundaries of the syndrome stream
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      in_frame <= 1'b0;
    end else if (syn_valid && syn_ready) begin
      in_frame <= !syn_last;
    end
  end

  cp_round_during_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      syn_valid && syn_ready && !in_frame && cor_valid && !cor_ready);

  cp_overrun :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) overrun);

endmodule

bind bol_top bol_top_cover_chk u_top_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .syn_valid(s_axis_syn_tvalid),
    .syn_ready(s_axis_syn_tready),
    .syn_last(s_axis_syn_tlast),
    .cor_valid(m_axis_cor_tvalid),
    .cor_ready(m_axis_cor_tready),
    .overrun(ev_overrun)
);
