// Lane link checker

module bol_lane_link_chk #(
    parameter integer NQ_W = 12,
    parameter integer NG_W = 11,
    parameter integer BEATS_W = 4,
    parameter integer HAS_BP = 0,
    parameter integer HAS_READOUT = 0,
    parameter integer HAS_WINDOW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic lane_rst_n,
    input logic [NQ_W-1:0] num_qubits,
    input logic [NG_W-1:0] num_gens,
    input logic [NG_W-1:0] num_checks,
    input logic tbl_wr_valid,
    input logic tbl_clear,
    input logic frame_clear,
    input logic round_start,
    input logic round_window,
    input logic cor_release,
    input logic ro_room,
    input logic chk_start,
    // Ports of the optional parts are unread in builds without them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BEATS_W-1:0] bp_beats,
    input logic ext_wr_valid,
    input logic walk_rd_en,
    input logic [NQ_W-1:0] lane_num_qubits,
    input logic [NG_W-1:0] lane_num_gens,
    input logic [NG_W-1:0] lane_num_checks,
    input logic lane_tbl_wr_valid,
    input logic lane_tbl_clear,
    input logic lane_frame_clear,
    input logic lane_round_start,
    input logic lane_round_window,
    input logic lane_cor_release,
    input logic lane_ro_room,
    input logic lane_chk_start,
    input logic [BEATS_W-1:0] lane_bp_beats,
    input logic lane_ext_wr_valid,
    input logic lane_walk_rd_en,
    input logic lane_tog_out_valid,
    input logic tog_out_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic lane_tbl_clear_busy,
    input logic lane_idle,
    input logic lane_cor_push,
    input logic lane_ev_deadline_stop,
    input logic lane_chk_done,
    input logic lane_chk_violation_valid,
    input logic lane_ev_bp_fault,
    input logic lane_ev_readout_limit,
    input logic tbl_clear_busy,
    input logic idle,
    input logic cor_push,
    input logic ev_deadline_stop,
    input logic chk_done,
    input logic chk_violation_valid,
    input logic ev_bp_fault,
    input logic ev_readout_limit
);

  // Hold the checks off until reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Follow the lane's own reset register
  // The lane block takes its reset from lane_rst_n through one more
  // register, so it listens to the link one cycle after lane_rst_n rises
  // and stops one cycle after it falls.
  logic lane_live;
  logic reset_seen_before;
  always @(posedge clk) begin
    lane_live <= lane_rst_n;
    reset_seen_before <= reset_seen;
  end

  // Towards the lane, every value it listens to is the shared side's value
  // of one cycle before. The lane leaves reset a cycle before the link, so
  // in its first cycle it sees the link's reset values, which must match
  // what the shared units drive in reset.
  logic towards_lane_live;
  assign towards_lane_live = reset_seen && reset_seen_before && lane_live;

  num_qubits_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_num_qubits == $past(num_qubits))
  else $error("%m: lane saw %0d qubits, shared side drove %0d", lane_num_qubits, $past(num_qubits));

  num_gens_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_num_gens == $past(num_gens))
  else $error("%m: lane saw %0d generators, shared side drove %0d", lane_num_gens, $past(num_gens));

  num_checks_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_num_checks == $past(num_checks))
  else $error("%m: lane saw %0d checks, shared side drove %0d", lane_num_checks, $past(num_checks));

  tbl_wr_valid_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_tbl_wr_valid == $past(tbl_wr_valid))
  else $error("%m: lane saw table write %0d, shared side drove %0d", lane_tbl_wr_valid, $past(tbl_wr_valid));

  tbl_clear_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_tbl_clear == $past(tbl_clear))
  else $error("%m: lane saw table clear %0d, shared side drove %0d", lane_tbl_clear, $past(tbl_clear));

  frame_clear_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_frame_clear == $past(frame_clear))
  else $error("%m: lane saw frame clear %0d, shared side drove %0d", lane_frame_clear, $past(frame_clear));

  round_start_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_round_start == $past(round_start))
  else $error("%m: lane saw round start %0d, shared side drove %0d", lane_round_start, $past(round_start));

  cor_release_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_cor_release == $past(cor_release))
  else $error("%m: lane saw credit %0d, shared side drove %0d", lane_cor_release, $past(cor_release));

  // The readout's room is high while the shared units are in reset, and
  // the link's reset value holds it off in the lane's first cycle, so only
  // room that the shared side gave may reach the lane
  ro_room_given :
  assert property (@(posedge clk) towards_lane_live && lane_ro_room |-> $past(ro_room))
  else $error("%m: lane saw readout room the shared side did not give");

  chk_start_passed :
  assert property (@(posedge clk) towards_lane_live |-> lane_chk_start == $past(chk_start))
  else $error("%m: lane saw check start %0d, shared side drove %0d", lane_chk_start, $past(chk_start));

  // Towards the shared units, every flag they listen to is the lane's flag
  // of one cycle before, so no request reaches them that the lane did not
  // raise
  logic towards_shared_live;
  assign towards_shared_live = reset_seen && reset_seen_before && rst_n;

  // Optional parts of the border
  generate
    if (HAS_WINDOW != 0) begin : g_window
      round_window_passed :
      assert property (@(posedge clk) towards_lane_live |-> lane_round_window == $past(round_window))
      else $error("%m: lane saw layer count %0d, shared side drove %0d", lane_round_window, $past(round_window));
    end

    if (HAS_BP != 0) begin : g_bp
      bp_beats_passed :
      assert property (@(posedge clk) towards_lane_live |-> lane_bp_beats == $past(bp_beats))
      else $error("%m: lane saw %0d BP beats, shared side drove %0d", lane_bp_beats, $past(bp_beats));

      ext_wr_valid_passed :
      assert property (@(posedge clk) towards_lane_live |-> lane_ext_wr_valid == $past(ext_wr_valid))
      else $error("%m: lane saw BP table write %0d, shared side drove %0d", lane_ext_wr_valid, $past(ext_wr_valid));
    end

    if (HAS_READOUT != 0) begin : g_readout
      walk_rd_en_passed :
      assert property (@(posedge clk) towards_lane_live |-> lane_walk_rd_en == $past(walk_rd_en))
      else $error("%m: lane saw walk read %0d, shared side drove %0d", lane_walk_rd_en, $past(walk_rd_en));

      tog_out_valid_passed :
      assert property (@(posedge clk) towards_shared_live |-> tog_out_valid == $past(lane_tog_out_valid))
      else $error("%m: shared side saw toggle %0d, lane drove %0d", tog_out_valid, $past(lane_tog_out_valid));
    end
  endgenerate

  // Flags towards the shared units
  tbl_clear_busy_passed :
  assert property (@(posedge clk) towards_shared_live |-> tbl_clear_busy == $past(lane_tbl_clear_busy))
  else $error("%m: shared side saw clear busy %0d, lane drove %0d", tbl_clear_busy, $past(lane_tbl_clear_busy));

  idle_passed :
  assert property (@(posedge clk) towards_shared_live |-> idle == $past(lane_idle))
  else $error("%m: shared side saw idle %0d, lane drove %0d", idle, $past(lane_idle));

  cor_push_passed :
  assert property (@(posedge clk) towards_shared_live |-> cor_push == $past(lane_cor_push))
  else $error("%m: shared side saw push %0d, lane drove %0d", cor_push, $past(lane_cor_push));

  ev_deadline_stop_passed :
  assert property (@(posedge clk) towards_shared_live |-> ev_deadline_stop == $past(lane_ev_deadline_stop))
  else $error("%m: shared side saw deadline stop %0d, lane drove %0d", ev_deadline_stop, $past(lane_ev_deadline_stop));

  chk_done_passed :
  assert property (@(posedge clk) towards_shared_live |-> chk_done == $past(lane_chk_done))
  else $error("%m: shared side saw check done %0d, lane drove %0d", chk_done, $past(lane_chk_done));

  chk_violation_valid_passed :
  assert property (@(posedge clk) towards_shared_live |-> chk_violation_valid == $past(lane_chk_violation_valid))
  else $error("%m: shared side saw violation %0d, lane drove %0d", chk_violation_valid, $past(lane_chk_violation_valid));

  ev_bp_fault_passed :
  assert property (@(posedge clk) towards_shared_live |-> ev_bp_fault == $past(lane_ev_bp_fault))
  else $error("%m: shared side saw BP fault %0d, lane drove %0d", ev_bp_fault, $past(lane_ev_bp_fault));

  ev_readout_limit_passed :
  assert property (@(posedge clk) towards_shared_live |-> ev_readout_limit == $past(lane_ev_readout_limit))
  else $error("%m: shared side saw readout limit %0d, lane drove %0d", ev_readout_limit, $past(lane_ev_readout_limit));

endmodule

bind bol_lane_link bol_lane_link_chk #(
    .NQ_W(BOL_NQ_W),
    .NG_W(BOL_NG_W),
    .BEATS_W(BOL_BP_BEATS_W),
    .HAS_BP(HAS_BP),
    .HAS_READOUT(HAS_READOUT),
    .HAS_WINDOW(HAS_WINDOW)
) u_lane_link_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_rst_n(lane_rst_n),
    .num_qubits(num_qubits),
    .num_gens(num_gens),
    .num_checks(num_checks),
    .tbl_wr_valid(tbl_wr_valid),
    .tbl_clear(tbl_clear),
    .frame_clear(frame_clear),
    .round_start(round_start),
    .round_window(round_window),
    .cor_release(cor_release),
    .ro_room(ro_room),
    .chk_start(chk_start),
    .bp_beats(bp_beats),
    .ext_wr_valid(ext_wr_valid),
    .walk_rd_en(walk_rd_en),
    .lane_num_qubits(lane_num_qubits),
    .lane_num_gens(lane_num_gens),
    .lane_num_checks(lane_num_checks),
    .lane_tbl_wr_valid(lane_tbl_wr_valid),
    .lane_tbl_clear(lane_tbl_clear),
    .lane_frame_clear(lane_frame_clear),
    .lane_round_start(lane_round_start),
    .lane_round_window(lane_round_window),
    .lane_cor_release(lane_cor_release),
    .lane_ro_room(lane_ro_room),
    .lane_chk_start(lane_chk_start),
    .lane_bp_beats(lane_bp_beats),
    .lane_ext_wr_valid(lane_ext_wr_valid),
    .lane_walk_rd_en(lane_walk_rd_en),
    .lane_tbl_clear_busy(lane_tbl_clear_busy),
    .lane_idle(lane_idle),
    .lane_cor_push(lane_cor_push),
    .lane_ev_deadline_stop(lane_ev_deadline_stop),
    .lane_chk_done(lane_chk_done),
    .lane_chk_violation_valid(lane_chk_violation_valid),
    .lane_ev_bp_fault(lane_ev_bp_fault),
    .lane_ev_readout_limit(lane_ev_readout_limit),
    .lane_tog_out_valid(lane_tog_out_valid),
    .tbl_clear_busy(tbl_clear_busy),
    .idle(idle),
    .cor_push(cor_push),
    .ev_deadline_stop(ev_deadline_stop),
    .chk_done(chk_done),
    .chk_violation_valid(chk_violation_valid),
    .ev_bp_fault(ev_bp_fault),
    .ev_readout_limit(ev_readout_limit),
    .tog_out_valid(tog_out_valid)
);
