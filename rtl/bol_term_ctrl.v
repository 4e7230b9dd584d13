// Lane round sequencing and termination

module bol_term_ctrl (
    clk,
    rst_n,
    round_start,
    round_kind,
    round_number,
    round_flip_cap,
    round_deadline,
    round_elapsed,
    idle,
    track_load,
    track_busy,
    track_zero,
    epoch_start,
    epoch_first,
    epoch_tag,
    dispatch_open,
    sweep_abort,
    sweep_busy,
    sweep_done,
    disp_valid,
    result_valid,
    sel_clear,
    sel_start,
    sel_done,
    sel_found,
    sel_gen,
    sel_mask,
    sel_empty,
    set_empty,
    commit_start,
    commit_gen,
    commit_mask,
    adj_hold,
    commit_tog_valid,
    commit_busy,
    commit_done,
    cor_room,
    status_push,
    status_beat,
    ev_deadline_stop,
    ev_readout_limit,
    round_readout,
    round_bp_on,
    elapsed,
    expired,
    bp_busy,
    bp_busy_next,
    bp_start,
    bp_done,
    bp_fault,
    bp_seed_cut,
    bp_iterations,
    bp_seeded,
    ev_bp_fault
);

  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;

  `include "bol_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire round_start;
  input wire [2-1:0] round_kind;
  input wire [BOL_ROUND_W-1:0] round_number;
  input wire [BOL_FLIPS_W-1:0] round_flip_cap;
  input wire [BOL_CYCLES_W-1:0] round_deadline;
  input wire [BOL_CYCLES_W-1:0] round_elapsed;
  output wire idle;
  output wire track_load;
  input wire track_busy;
  input wire track_zero;
  output wire epoch_start;
  output wire epoch_first;
  output wire [BOL_EPOCH_TAG_W-1:0] epoch_tag;
  output wire dispatch_open;
  output wire sweep_abort;
  input wire sweep_busy;
  input wire sweep_done;
  input wire [NUM_ENGINES-1:0] disp_valid;
  input wire [NUM_ENGINES-1:0] result_valid;
  output wire sel_clear;
  output wire sel_start;
  input wire sel_done;
  input wire sel_found;
  input wire [BOL_GEN_W-1:0] sel_gen;
  input wire [BOL_MASK_W-1:0] sel_mask;
  input wire sel_empty;
  input wire set_empty;
  output wire commit_start;
  output wire [BOL_GEN_W-1:0] commit_gen;
  output wire [BOL_MASK_W-1:0] commit_mask;
  output wire adj_hold;
  input wire commit_tog_valid;
  input wire commit_busy;
  input wire commit_done;
  input wire [BOL_COR_ROOM_W-1:0] cor_room;
  output wire status_push;
  output wire [BOL_AXIS_W-1:0] status_beat;
  output wire ev_deadline_stop;
  output wire ev_readout_limit;
  output wire round_readout;
  input wire round_bp_on;
  output wire [BOL_CYCLES_W-1:0] elapsed;
  output wire expired;
  input wire bp_busy;
  input wire bp_busy_next;
  output wire bp_start;
  input wire bp_done;
  input wire bp_fault;
  input wire bp_seed_cut;
  input wire [BOL_BP_ITERS_W-1:0] bp_iterations;
  input wire [BOL_BP_SEEDED_W-1:0] bp_seeded;
  output wire ev_bp_fault;

  // Round states
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_LOAD = 4'd1;
  localparam [3:0] STATE_BP = 4'd12;
  localparam [3:0] STATE_SEEDED = 4'd13;
  localparam [3:0] STATE_EPOCH = 4'd2;
  localparam [3:0] STATE_SCORE = 4'd3;
  localparam [3:0] STATE_SELECT = 4'd4;
  localparam [3:0] STATE_CHOOSE = 4'd5;
  localparam [3:0] STATE_ROOM = 4'd6;
  localparam [3:0] STATE_COMMIT = 4'd7;
  localparam [3:0] STATE_APPLY = 4'd8;
  localparam [3:0] STATE_STOP = 4'd9;
  localparam [3:0] STATE_CLEAR = 4'd10;
  localparam [3:0] STATE_STATUS = 4'd11;

  // Counter widths and room needs
  localparam integer RESULTS_W = 7;
  localparam integer ENGINE_COUNT_W = 3;
  localparam [BOL_CYCLES_W-1:0] CYCLES_MAX = {BOL_CYCLES_W{1'b1}};
  localparam integer GUARD_PLUS_ONE_VALUE = BOL_DEADLINE_GUARD + 1;
  localparam [BOL_CYCLES_W:0] GUARD_PLUS_ONE = GUARD_PLUS_ONE_VALUE[BOL_CYCLES_W:0];
  localparam [BOL_COR_ROOM_W-1:0] ROOM_SHORT_COMMIT = 2;
  localparam [BOL_COR_ROOM_W-1:0] ROOM_LONG_COMMIT = 3;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [3:0] stop_code_reg;
  reg [3:0] stop_code_next;
  reg [BOL_ROUND_W-1:0] round_number_reg;
  reg readout_reg;
  reg [BOL_FLIPS_W-1:0] flip_cap_reg;
  reg [BOL_FLIPS_W-1:0] flips_reg;
  reg [BOL_FLIPS_W-1:0] flips_next;
  reg [BOL_CYCLES_W-1:0] elapsed_reg;
  reg [BOL_CYCLES_W-1:0] limit_minus_one_reg;
  reg limit_zero_reg;
  reg expired_reg;
  reg [BOL_CYCLES_W-1:0] cycles_reg;
  reg [BOL_EPOCH_TAG_W-1:0] tag_reg;
  reg dispatch_open_reg;
  reg [RESULTS_W-1:0] results_reg;
  reg sweep_done_reg;
  reg [BOL_GEN_W-1:0] commit_gen_reg;
  reg [BOL_MASK_W-1:0] commit_mask_reg;
  reg [BOL_COR_ROOM_W-1:0] room_needed_reg;
  reg commit_done_seen_reg;
  reg commit_tog_seen_reg;
  reg bp_on_reg;
  reg [BOL_BP_ITERS_W-1:0] bp_iterations_reg;
  reg [BOL_BP_SEEDED_W-1:0] bp_seeded_reg;

  function [ENGINE_COUNT_W-1:0] count_engines;
    input [NUM_ENGINES-1:0] bits;
    integer engine;
    begin
      count_engines = {ENGINE_COUNT_W{1'b0}};
      for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
        count_engines = count_engines + {{(ENGINE_COUNT_W - 1) {1'b0}}, bits[engine]};
      end
    end
  endfunction

  // Accept a round only on a clean lane
  wire lane_clean = state_reg == STATE_IDLE && sel_empty && set_empty && !sweep_busy &&
      results_reg == {RESULTS_W{1'b0}} && !track_busy && !commit_busy && !bp_busy;
  wire round_accept = round_start && lane_clean;
  wire round_decode = round_kind == BOL_ROUND_DECODE || round_kind == BOL_ROUND_READOUT;

  // A readout ends at its own limit with a stop code of its own
  wire [3:0] limit_code = readout_reg ? BOL_STOP_READOUT_LIMIT : BOL_STOP_DEADLINE;

  // Track engine results in flight
  wire [NUM_ENGINES-1:0] dispatched = disp_valid & {NUM_ENGINES{dispatch_open_reg}};
  wire [ENGINE_COUNT_W-1:0] dispatch_count = count_engines(dispatched);
  wire [ENGINE_COUNT_W-1:0] return_count = count_engines(result_valid);
  wire [RESULTS_W-1:0] results_next = results_reg +
      {{(RESULTS_W - ENGINE_COUNT_W) {1'b0}}, dispatch_count} -
      {{(RESULTS_W - ENGINE_COUNT_W) {1'b0}}, return_count};

  // The selector takes a selection in the cycle after its last update, so
  // the scoring ends in the cycle of the last result.
  wire scoring_drained = !sweep_busy && dispatched == {NUM_ENGINES{1'b0}} &&
      results_reg == {{(RESULTS_W - ENGINE_COUNT_W) {1'b0}}, return_count};

  // Size the selected commit
  reg [3:0] mask_weight;

  always @(*) begin : mask_count
    integer slot;
    mask_weight = 4'd0;
    for (slot = 0; slot < BOL_MASK_W; slot = slot + 1) begin
      mask_weight = mask_weight + {3'd0, sel_mask[slot]};
    end
  end

  wire [BOL_COR_ROOM_W-1:0] room_needed_next =
      mask_weight > 4'd4 ? ROOM_LONG_COMMIT : ROOM_SHORT_COMMIT;

  // Commit completion
  wire commit_settled = (commit_done_seen_reg || commit_done) && commit_tog_seen_reg &&
      !commit_tog_valid && !track_busy;
  wire [BOL_FLIPS_W-1:0] flips_plus_one = flips_reg + {{(BOL_FLIPS_W - 1) {1'b0}}, 1'b1};

  // Start the next epoch as soon as the commit names its changed checks
  // The engines read live, which the tracker toggles in the cycle after the
  // commit's toggle, so adj_hold keeps the adjacency reads back until then.
  wire epoch_begin = state_reg == STATE_EPOCH ||
      state_reg == STATE_APPLY && commit_tog_valid && flips_plus_one != flip_cap_reg;

  // Deadline limit at round start
  wire [BOL_CYCLES_W:0] limit_minus_one_next = {1'b0, round_deadline} - GUARD_PLUS_ONE;
  wire [BOL_CYCLES_W-1:0] round_elapsed_next =
      round_elapsed == CYCLES_MAX ? CYCLES_MAX : round_elapsed + 1'b1;
  wire [BOL_CYCLES_W-1:0] elapsed_next =
      elapsed_reg == CYCLES_MAX ? CYCLES_MAX : elapsed_reg + 1'b1;

  // Next state
  always @(*) begin
    state_next = state_reg;
    stop_code_next = stop_code_reg;
    flips_next = flips_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (round_accept) begin
          flips_next = {BOL_FLIPS_W{1'b0}};
          if (round_decode) begin
            state_next = STATE_LOAD;
          end else begin
            state_next = STATE_STATUS;
            stop_code_next = round_kind == BOL_ROUND_NO_CODE ? BOL_STOP_NO_CODE : BOL_STOP_FRAMING;
          end
        end
      end
      STATE_LOAD: begin
        if (!track_busy) begin
          if (track_zero) begin
            state_next = STATE_STATUS;
            stop_code_next = BOL_STOP_ZERO;
          end else if (bp_on_reg) begin
            state_next = STATE_BP;
          end else if (flip_cap_reg == {BOL_FLIPS_W{1'b0}}) begin
            state_next = STATE_STATUS;
            stop_code_next = BOL_STOP_FLIP_CAP;
          end else if (expired_reg) begin
            state_next = STATE_STATUS;
            stop_code_next = limit_code;
          end else begin
            state_next = STATE_EPOCH;
          end
        end
      end
      STATE_BP: begin
        if (bp_done) begin
          if (bp_fault) begin
            state_next = STATE_STATUS;
            stop_code_next = BOL_STOP_BP_FAULT;
          end else if (bp_seed_cut) begin
            state_next = STATE_STATUS;
            stop_code_next = limit_code;
          end else begin
            state_next = STATE_SEEDED;
          end
        end
      end
      STATE_SEEDED: begin
        if (!track_busy) begin
          if (track_zero) begin
            state_next = STATE_STATUS;
            stop_code_next = BOL_STOP_CONVERGED;
          end else if (flip_cap_reg == {BOL_FLIPS_W{1'b0}}) begin
            state_next = STATE_STATUS;
            stop_code_next = BOL_STOP_FLIP_CAP;
          end else if (expired_reg) begin
            state_next = STATE_STATUS;
            stop_code_next = limit_code;
          end else begin
            state_next = STATE_EPOCH;
          end
        end
      end
      STATE_EPOCH: begin
        state_next = STATE_SCORE;
      end
      STATE_SCORE: begin
        if (expired_reg) begin
          state_next = STATE_STOP;
          stop_code_next = limit_code;
        end else if ((sweep_done_reg || sweep_done) && scoring_drained) begin
          state_next = STATE_SELECT;
        end
      end
      STATE_SELECT: begin
        state_next = STATE_CHOOSE;
      end
      STATE_CHOOSE: begin
        if (sel_done) begin
          if (expired_reg) begin
            state_next = STATE_STOP;
            stop_code_next = limit_code;
          end else if (!sel_found) begin
            state_next = STATE_STOP;
            stop_code_next = BOL_STOP_CONVERGED;
          end else if (cor_room >= room_needed_next) begin
            state_next = STATE_COMMIT;
          end else begin
            state_next = STATE_ROOM;
          end
        end
      end
      STATE_ROOM: begin
        if (expired_reg) begin
          state_next = STATE_STOP;
          stop_code_next = limit_code;
        end else if (cor_room >= room_needed_reg) begin
          state_next = STATE_COMMIT;
        end
      end
      STATE_COMMIT: begin
        state_next = STATE_APPLY;
      end
      STATE_APPLY: begin
        if (commit_settled) begin
          flips_next = flips_plus_one;
          if (track_zero) begin
            state_next = STATE_STOP;
            stop_code_next = BOL_STOP_CONVERGED;
          end else if (flips_plus_one == flip_cap_reg) begin
            state_next = STATE_STOP;
            stop_code_next = BOL_STOP_FLIP_CAP;
          end else if (expired_reg) begin
            state_next = STATE_STOP;
            stop_code_next = limit_code;
          end else begin
            state_next = STATE_SCORE;
          end
        end
      end
      STATE_STOP: begin
        state_next = STATE_CLEAR;
      end
      STATE_CLEAR: begin
        state_next = STATE_STATUS;
      end
      STATE_STATUS: begin
        if (cor_room != {BOL_COR_ROOM_W{1'b0}}) begin
          state_next = STATE_IDLE;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      stop_code_reg <= BOL_STOP_ZERO;
      flips_reg <= {BOL_FLIPS_W{1'b0}};
      tag_reg <= {BOL_EPOCH_TAG_W{1'b0}};
      dispatch_open_reg <= 1'b0;
      results_reg <= {RESULTS_W{1'b0}};
      sweep_done_reg <= 1'b0;
      commit_done_seen_reg <= 1'b0;
      commit_tog_seen_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      stop_code_reg <= stop_code_next;
      flips_reg <= flips_next;
      results_reg <= results_next;

      // Open dispatch for one epoch under a fresh tag
      if (epoch_begin) begin
        tag_reg <= tag_reg + 1'b1;
        dispatch_open_reg <= 1'b1;
        sweep_done_reg <= 1'b0;
      end else if (state_reg == STATE_STOP) begin
        tag_reg <= tag_reg + 1'b1;
        dispatch_open_reg <= 1'b0;
      end else if (sweep_done) begin
        sweep_done_reg <= 1'b1;
      end

      // Note the commit's toggle and completion
      if (state_reg == STATE_COMMIT) begin
        commit_done_seen_reg <= 1'b0;
        commit_tog_seen_reg  <= 1'b0;
      end else begin
        if (commit_done) begin
          commit_done_seen_reg <= 1'b1;
        end
        if (commit_tog_valid) begin
          commit_tog_seen_reg <= 1'b1;
        end
      end
    end
  end

  // Round fields and timing
  always @(posedge clk) begin
    if (!rst_n) begin
      round_number_reg <= {BOL_ROUND_W{1'b0}};
      readout_reg <= 1'b0;
      flip_cap_reg <= {BOL_FLIPS_W{1'b0}};
      elapsed_reg <= {BOL_CYCLES_W{1'b0}};
      limit_minus_one_reg <= {BOL_CYCLES_W{1'b0}};
      limit_zero_reg <= 1'b1;
      expired_reg <= 1'b1;
      cycles_reg <= {BOL_CYCLES_W{1'b0}};
    end else if (round_accept) begin
      round_number_reg <= round_number;
      readout_reg <= round_kind == BOL_ROUND_READOUT;
      flip_cap_reg <= round_flip_cap;
      elapsed_reg <= round_elapsed_next;
      limit_minus_one_reg <= limit_minus_one_next[BOL_CYCLES_W-1:0];
      limit_zero_reg <= limit_minus_one_next[BOL_CYCLES_W];
      expired_reg <= 1'b0;
      cycles_reg <= round_elapsed;
    end else begin
      elapsed_reg <= elapsed_next;

      // Flag the cycle in which elapsed reaches the deadline less the guard
      expired_reg <= limit_zero_reg || elapsed_reg >= limit_minus_one_reg;
      if (state_next == STATE_STOP || (state_next == STATE_STATUS && state_reg == STATE_LOAD)) begin
        cycles_reg <= elapsed_reg;
      end
      if (state_next == STATE_STATUS && (state_reg == STATE_BP || state_reg == STATE_SEEDED)) begin
        cycles_reg <= elapsed_reg;
      end
    end
  end

  // BP decision and results of the round
  always @(posedge clk) begin
    if (!rst_n) begin
      bp_on_reg <= 1'b0;
      bp_iterations_reg <= {BOL_BP_ITERS_W{1'b0}};
      bp_seeded_reg <= {BOL_BP_SEEDED_W{1'b0}};
    end else if (round_accept) begin
      bp_on_reg <= HAS_BP != 0 && round_bp_on;
      bp_iterations_reg <= {BOL_BP_ITERS_W{1'b0}};
      bp_seeded_reg <= {BOL_BP_SEEDED_W{1'b0}};
    end else if (state_reg == STATE_BP && bp_done) begin
      bp_iterations_reg <= bp_iterations;
      bp_seeded_reg <= bp_seeded;
    end
  end

  // Idle flag for the top, from a register
  // The top starts a round when both lanes and the readout decoder are
  // idle, and the round start reaches every register that latches the
  // round, so the flag leaves the lane straight from a register. A clean
  // lane stays clean until it accepts a round, and the round units' busy
  // flags fall before the round's status, so the flag is loaded with the
  // next cycle's state, result count and BP flag, whose table check starts
  // and ends between rounds, and this cycle's other unit flags. The lane's
  // checker asserts that it equals lane_clean in every cycle.
  reg idle_reg;
  wire units_clean = sel_empty && set_empty && !sweep_busy && !track_busy && !commit_busy &&
      !bp_busy_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= state_next == STATE_IDLE && results_next == {RESULTS_W{1'b0}} && units_clean;
    end
  end

  // Selection held for the commit
  always @(posedge clk) begin
    if (state_reg == STATE_CHOOSE && sel_done) begin
      commit_gen_reg  <= sel_gen;
      commit_mask_reg <= sel_mask;
      room_needed_reg <= room_needed_next;
    end
  end

  // Status beat
  reg [BOL_AXIS_W-1:0] status_fields;

  always @(*) begin
    status_fields = {BOL_AXIS_W{1'b0}};
    status_fields[BOL_ST_ROUND_LSB+:BOL_ROUND_W] = round_number_reg;
    status_fields[BOL_ST_FLIPS_LSB+:BOL_FLIPS_W] = flips_reg;
    status_fields[BOL_ST_BP_ITERS_LSB+:BOL_BP_ITERS_W] = bp_iterations_reg;
    status_fields[BOL_ST_SEEDED_LSB+:BOL_BP_SEEDED_W] = bp_seeded_reg;
    status_fields[BOL_ST_CYCLES_LSB+:BOL_CYCLES_W] = cycles_reg;
    status_fields[BOL_ST_STOP_LSB+:4] = stop_code_reg;
  end

  wire status_fire = state_reg == STATE_STATUS && cor_room != {BOL_COR_ROOM_W{1'b0}};

  assign idle = idle_reg;
  assign track_load = round_accept && round_decode;
  assign epoch_start = epoch_begin;
  assign epoch_first = state_reg == STATE_EPOCH;
  assign epoch_tag = tag_reg;
  assign dispatch_open = dispatch_open_reg;
  assign sweep_abort = state_reg == STATE_STOP;
  assign sel_clear = state_reg == STATE_CLEAR;
  assign sel_start = state_reg == STATE_SELECT;
  assign commit_start = state_reg == STATE_COMMIT;
  assign commit_gen = commit_gen_reg;
  assign commit_mask = commit_mask_reg;
  assign adj_hold = state_reg == STATE_COMMIT || state_reg == STATE_APPLY && !commit_tog_seen_reg;
  assign status_push = status_fire;
  assign status_beat = status_fields;
  assign ev_deadline_stop = status_fire && stop_code_reg == BOL_STOP_DEADLINE;
  assign ev_readout_limit = status_fire && stop_code_reg == BOL_STOP_READOUT_LIMIT;
  assign ev_bp_fault = status_fire && stop_code_reg == BOL_STOP_BP_FAULT;
  assign round_readout = readout_reg;
  assign elapsed = elapsed_reg;
  assign expired = expired_reg;
  assign bp_start = state_reg == STATE_LOAD && state_next == STATE_BP;

endmodule
