// Readout decoder checkers

module bol_readout_chk #(
    parameter int BEATS_W = 3,
    parameter int ROW_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic idle,
    input logic capture,
    input logic fold,
    input logic walk_en,
    input logic [ROW_W-1:0] row,
    input logic [ROW_W-1:0] last_row,
    input logic [BEATS_W-1:0] beats,
    input logic lane_start,
    input logic x_idle,
    input logic z_idle,
    input logic x_busy,
    input logic z_busy,
    input logic ro_valid,
    input logic ro_ready,
    input logic ro_lane,
    input logic [63:0] ro_data,
    input logic frame_clear,
    input logic ev_readout_done,
    input logic tbl_clear,
    input logic clear_busy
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

  // Count rows, lane starts and parity beats of the readout in flight
  int unsigned rows_walked;
  int unsigned starts;
  int unsigned beats_handed;
  int unsigned x_beats_handed;

  always_ff @(posedge clk) begin
    if (!rst_n || capture) begin
      rows_walked <= 0;
      starts <= 0;
      beats_handed <= 0;
      x_beats_handed <= 0;
    end else begin
      rows_walked <= rows_walked + 32'(walk_en);
      starts <= starts + 32'(lane_start);
      beats_handed <= beats_handed + 32'(ro_valid && ro_ready);
      x_beats_handed <= x_beats_handed + 32'(ro_valid && ro_ready && !ro_lane);
    end
  end

  wire lanes_done = x_idle && z_idle && !x_busy && !z_busy;

  // A readout is taken only by an idle decoder, with both lanes idle
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> idle && x_idle && z_idle)
  else $error("%m: readout taken while busy");

  // The frame is applied in the cycle after the capture, before the first row
  a_fold_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) capture |=> fold && !walk_en)
  else $error("%m: frame not applied in the cycle after the capture");

  a_walk_after_fold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fold |=> walk_en && rows_walked == 0 && !fold)
  else $error("%m: walk did not start right after the frame was applied");

  // The walk visits each row once, in order, and ends before the lanes start
  a_walk_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_en |-> 32'(row) == rows_walked)
  else $error("%m: walk row %0d out of order", row);

  a_walk_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_en |-> row <= last_row)
  else $error("%m: walk past the last row");

  a_start_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lane_start |-> rows_walked == 32'(last_row) + 1 && !walk_en)
  else $error("%m: lanes started before the walk ended");

  a_start_on_quiet_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_start |-> lanes_done && starts == 0)
  else $error("%m: lane start with a busy lane or a second start in one readout");

  a_lanes_leave_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_start |=> !x_idle && !z_idle)
  else $error("%m: a lane did not take the readout's start");

  // Parity beats only after both lanes and toggle queues are done
  a_beats_after_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ro_valid |-> lanes_done && starts == 1)
  else $error("%m: parity beat while a lane or its toggle queue is busy");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ro_valid && !ro_ready |=> ro_valid && $stable(ro_data) && $stable(ro_lane))
  else $error("%m: parity beat changed before it was taken");

  a_x_beats_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ro_valid && ro_lane |-> x_beats_handed == 32'(beats))
  else $error("%m: Z parity beat before every X beat");

  a_beats_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ro_valid |-> beats_handed < 2 * 32'(beats))
  else $error("%m: more parity beats than the operator count needs");

  // The frame is cleared once, after the last parity beat, and then idle
  a_clear_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_clear |-> beats_handed == 2 * 32'(beats) && starts == 1 && lanes_done && !ro_valid)
  else $error("%m: frame cleared before the readout ended");

  a_clear_then_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_clear |=> idle && !frame_clear)
  else $error("%m: readout not idle after its frame clear");

  a_done_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ev_readout_done == frame_clear)
  else $error("%m: readout done event apart from the frame clear");

  // The mask tables are cleared only between readouts
  a_table_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tbl_clear || clear_busy |-> idle && !take)
  else $error("%m: table clear during a readout");

endmodule

module bol_readout_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic capture,
    input logic busy,
    input logic walk_en,
    input logic [7:0] drain_sel,
    input logic queue_push,
    input logic queue_full,
    input logic current_valid,
    input logic [8*11-1:0] current_qubits,
    input logic [7:0] current_mask,
    input logic [8*3-1:0] current_rounds,
    input logic [2:0] current_last,
    input logic [2:0] drain_round,
    input logic [7:0] drain_taken,
    input logic wr_valid,
    input logic staged_write,
    input logic clear_busy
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

  // Check the drain rounds of the current toggle entry
  // A slot is pending while its round has not passed. A taken slot must be
  // the only one of its bank this cycle and the lowest pending one of it,
  // and every slot of the entry drains by its last round.
  logic bank_shared;
  logic lower_pending;
  logic slot_after_last;

  always_comb begin
    bank_shared = 1'b0;
    lower_pending = 1'b0;
    slot_after_last = drain_round > current_last;
    for (int slot = 0; slot < 8; slot++) begin
      if (current_mask[slot] && current_rounds[slot*3+:3] > current_last) begin
        slot_after_last = 1'b1;
      end
      for (int lower = 0; lower < slot; lower++) begin
        if (current_qubits[lower*11+:3] == current_qubits[slot*11+:3]) begin
          if (drain_taken[slot] && drain_taken[lower]) begin
            bank_shared = 1'b1;
          end
          if (drain_taken[slot] && current_mask[lower] && current_rounds[lower*3+:3] >= drain_round) begin
            lower_pending = 1'b1;
          end
        end
      end
    end
  end

  a_drain_one_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bank_shared)
  else $error("%m: toggle drain took two slots of one mask bank in a cycle");

  a_drain_lowest_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !lower_pending)
  else $error("%m: toggle drain took a slot ahead of a lower pending slot of its bank");

  a_drain_within_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) current_valid |-> !slot_after_last)
  else $error("%m: toggle slot scheduled after the entry's last drain round");

  a_drain_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) current_valid |-> drain_taken != 8'd0)
  else $error("%m: toggle drain idle with an entry in hand");

  // The toggle queue never overflows
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_push |-> !queue_full)
  else $error("%m: toggle pushed into a full queue");

  // The walk and the drain never share the mask banks
  a_walk_or_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(walk_en && drain_sel != 8'd0))
  else $error("%m: walk and toggle drain read the mask banks in one cycle");

  a_capture_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) capture |-> !busy)
  else $error("%m: readout captured with the walk or the queue busy");

  a_no_read_writing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wr_valid || clear_busy |-> !walk_en && drain_sel == 8'd0)
  else $error("%m: mask table read during a write or clear");

  a_no_read_staged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) staged_write |-> !walk_en && drain_sel == 8'd0)
  else $error("%m: mask table read before a staged write has landed");

endmodule

module bol_readout_tables_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_rd_en,
    input logic q2c_rd_en,
    input logic wr_valid,
    input logic clear,
    input logic clear_busy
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

  // The walk and the seed never share the qubit-to-check banks
  a_walk_or_seed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(walk_rd_en && q2c_rd_en))
  else $error("%m: readout walk and BP seed read the qubit-to-check banks in one cycle");

  a_walk_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_rd_en |-> !wr_valid && !clear && !clear_busy)
  else $error("%m: readout walk during a table write or clear");

endmodule

bind bol_readout bol_readout_chk #(
    .BEATS_W(BEATS_W),
    .ROW_W  (ROW_IN_W)
) u_readout_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .idle(idle),
    .capture(capture),
    .fold(fold),
    .walk_en(walk_en),
    .row(row_reg),
    .last_row(last_row_reg),
    .beats(beats_reg),
    .lane_start(lane_start),
    .x_idle(x_idle),
    .z_idle(z_idle),
    .x_busy(x_busy),
    .z_busy(z_busy),
    .ro_valid(ro_valid),
    .ro_ready(ro_ready),
    .ro_lane(ro_lane),
    .ro_data(ro_data),
    .frame_clear(frame_clear),
    .ev_readout_done(ev_readout_done),
    .tbl_clear(tbl_clear),
    .clear_busy(clear_busy)
);

bind bol_readout_lane bol_readout_lane_chk u_readout_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .capture(capture),
    .busy(busy),
    .walk_en(walk_en),
    .drain_sel(drain_sel),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .current_valid(current_valid_reg),
    .current_qubits(current_qubits_reg),
    .current_mask(current_mask_reg),
    .current_rounds(current_rounds_reg),
    .current_last(current_last_reg),
    .drain_round(drain_round_reg),
    .drain_taken(drain_taken),
    .wr_valid(wr_valid),
    .staged_write(in_valid_reg || (|word_write_bits)),
    .clear_busy(clear_busy)
);

bind bol_code_tables bol_readout_tables_chk u_readout_tables_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_rd_en(walk_rd_en),
    .q2c_rd_en(q2c_rd_en),
    .wr_valid(wr_valid),
    .clear(clear),
    .clear_busy(clear_busy)
);
