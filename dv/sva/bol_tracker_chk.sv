// Tracker toggle checker

module bol_tracker_chk #(
    parameter integer MAX_QUBITS = 2048,
    parameter integer MAX_GENS   = 1024,
    parameter integer HAS_WINDOW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic frame_clear,
    input logic round_load,
    input logic round_window,
    input logic [MAX_GENS-1:0] measured,
    input logic tog_valid,
    input logic [87:0] tog_qubits,
    input logic [7:0] tog_qubit_mask,
    input logic [159:0] tog_checks,
    input logic [15:0] tog_check_mask,
    input logic [MAX_GENS-1:0] live,
    input logic [MAX_GENS-1:0] score_pos,
    input logic [MAX_GENS-1:0] score_neg,
    input logic [10:0] pos_weight,
    input logic pos_zero,
    input logic window_on,
    input logic busy,
    input logic [MAX_QUBITS-1:0] frame,
    input logic [MAX_GENS-1:0] frame_syndrome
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

  localparam int QubitW = 11;
  localparam int CheckW = 10;

  // Qubit and check sets of a toggle, an index listed twice cancelling
  function automatic logic [MAX_QUBITS-1:0] qubit_set();
    qubit_set = '0;
    for (int slot = 0; slot < 8; slot++) begin
      if (tog_qubit_mask[slot] && int'(tog_qubits[slot*QubitW+:QubitW]) < MAX_QUBITS) begin
        qubit_set[tog_qubits[slot*QubitW+:QubitW]] = !qubit_set[tog_qubits[slot*QubitW+:QubitW]];
      end
    end
  endfunction

  function automatic logic [MAX_GENS-1:0] check_set();
    check_set = '0;
    for (int slot = 0; slot < 16; slot++) begin
      if (tog_check_mask[slot] && int'(tog_checks[slot*CheckW+:CheckW]) < MAX_GENS) begin
        check_set[tog_checks[slot*CheckW+:CheckW]] = !check_set[tog_checks[slot*CheckW+:CheckW]];
      end
    end
  endfunction

  // Toggle taken in the cycle after it is presented, then applied
  // A round load, a frame clear or a reset drops a toggle that is presented
  // in its cycle or that has not yet been applied.
  logic taken;
  logic [MAX_QUBITS-1:0] qubits_taken;
  logic [MAX_GENS-1:0] checks_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_clear || round_load) begin
      taken <= 1'b0;
    end else begin
      taken <= tog_valid;
    end
    if (tog_valid) begin
      qubits_taken <= qubit_set();
      checks_taken <= check_set();
    end
  end

  a_frame_toggled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) taken && !frame_clear && !round_load |=>
      frame == ($past(
      frame
  ) ^ $past(
      qubits_taken
  )) && frame_syndrome == ($past(
      frame_syndrome
  ) ^ $past(
      checks_taken
  )) && live == ($past(
      live
  ) ^ $past(
      checks_taken
  )))
  else $error("%m: frame or syndromes not toggled by exactly the toggle's qubits and checks");

  // A toggled check keeps its layers' agreement, so +1 and -1 trade places
  a_scores_swapped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) taken && !frame_clear && !round_load |=>
      score_pos == (($past(
      score_pos
  ) & ~$past(
      checks_taken
  )) | ($past(
      score_neg
  ) & $past(
      checks_taken
  ))) && score_neg == (($past(
      score_neg
  ) & ~$past(
      checks_taken
  )) | ($past(
      score_pos
  ) & $past(
      checks_taken
  ))))
  else $error("%m: scores of the toggled checks not swapped");

  // Invariant 1 in window form
  // The checker keeps the measured syndromes of the last two loads. A reset
  // forgets them, because the layers hold through it and may be unknown.
  logic [MAX_GENS-1:0] newer_measured;
  logic [MAX_GENS-1:0] older_measured;
  logic newer_known;
  logic older_known;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      newer_known <= 1'b0;
      older_known <= 1'b0;
    end else if (frame_clear) begin
      newer_measured <= '0;
      older_measured <= '0;
      newer_known <= 1'b1;
      older_known <= 1'b1;
    end else if (round_load) begin
      newer_measured <= measured;
      older_measured <= newer_measured;
      newer_known <= 1'b1;
      older_known <= newer_known;
    end
  end

  // Derive the older layer from the scores
  // Only pos and neg are stored. A check with score 0 has one layer set, and
  // live names which one.
  wire [MAX_GENS-1:0] older_layer = score_pos | (~score_neg & ~live);

  a_newer_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      newer_known |-> live == (newer_measured ^ frame_syndrome))
  else $error("%m: live differs from the newer round's measured syndrome XOR frame syndrome");

  a_older_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      older_known && window_on |-> older_layer == (older_measured ^ frame_syndrome) &&
      score_pos == (live & older_layer) && score_neg == (~live & ~older_layer))
  else
    $error("%m: older layer differs from the older round's measured syndrome XOR frame syndrome");

  a_single_scores :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      newer_known && !window_on |-> score_pos == live && score_neg == ~live)
  else $error("%m: at W = 1 the scores differ from the live syndrome");

  a_window_sampled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      round_load && !frame_clear |=> window_on == (HAS_WINDOW != 0 && $past(
      round_window
  )))
  else $error("%m: window flag not taken from the round load");

  a_window_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_clear |=> !window_on)
  else $error("%m: window flag left on by a frame clear");

  // Weight follows the scores once a lone toggle's count is in
  // The count lands three cycles after the toggle is taken. Only a toggle
  // with no other toggle, load or clear in the two cycles before it and
  // until its count is in is checked, since those change the scores or the
  // weight on another schedule.
  logic [4:0] taken_history;
  logic [6:0] load_history;
  logic [MAX_GENS-1:0] live_before;
  logic [MAX_GENS-1:0] pos_before;
  logic [10:0] weight_before;

  always_ff @(posedge clk) begin
    taken_history <= {taken_history[3:0], taken};
    load_history  <= {load_history[5:0], !rst_n || frame_clear || round_load};
    if (taken) begin
      live_before   <= live;
      pos_before    <= score_pos;
      weight_before <= pos_weight;
    end
  end

  wire lone_toggle_counted = taken_history == 5'b00100 && load_history == '0;

  a_weight_follows_scores :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lone_toggle_counted |->
      pos_weight - weight_before == 11'($countones(
      score_pos
  )) - 11'($countones(
      pos_before
  )))
  else $error("%m: weight changed by other than the toggle's change of score +1 checks");

  // At W = 1 the newer layer alone is the window
  a_weight_follows_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lone_toggle_counted && !window_on |->
      pos_weight - weight_before == 11'($countones(
      live
  )) - 11'($countones(
      live_before
  )))
  else $error("%m: live weight changed by other than the toggle's change of live weight");

  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !busy |-> pos_zero == (pos_weight == '0))
  else $error("%m: pos_zero disagrees with the weight");

endmodule

bind bol_tracker bol_tracker_chk #(
    .MAX_QUBITS(MAX_QUBITS),
    .MAX_GENS  (MAX_GENS),
    .HAS_WINDOW(HAS_WINDOW)
) u_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_clear(frame_clear),
    .round_load(round_load),
    .round_window(round_window),
    .measured(measured),
    .tog_valid(tog_valid),
    .tog_qubits(tog_qubits),
    .tog_qubit_mask(tog_qubit_mask),
    .tog_checks(tog_checks),
    .tog_check_mask(tog_check_mask),
    .live(live),
    .score_pos(score_pos),
    .score_neg(score_neg),
    .pos_weight(pos_weight),
    .pos_zero(pos_zero),
    .window_on(window_on),
    .busy(busy),
    .frame(frame),
    .frame_syndrome(frame_syndrome)
);
