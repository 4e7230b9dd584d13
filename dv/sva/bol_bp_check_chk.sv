// BP table commit check checker

module bol_bp_check_chk (
    clk,
    rst_n,
    start,
    beats,
    sched_rd_en,
    sched_rd_beat,
    place_rd_en,
    place_rd_slot,
    busy,
    done,
    violation_valid,
    violation_kind,
    violation_detail
);

  parameter integer MAX_QUBITS = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Placement walk, missing scan, schedule walk and pipeline drain
  localparam integer WALK_LIMIT = MAX_QUBITS + MAX_QUBITS / 64 + BOL_BP_MAX_BEATS + 16;

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic [BOL_BP_BEATS_W-1:0] beats;
  input logic sched_rd_en;
  input logic [BOL_BP_BEAT_W-1:0] sched_rd_beat;
  input logic place_rd_en;
  input logic [BOL_QUBIT_W-1:0] place_rd_slot;
  input logic busy;
  input logic done;
  input logic violation_valid;
  input logic [3:0] violation_kind;
  input logic [3:0] violation_detail;

  // Hold the checks off until the first reset
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = rst_n && reset_seen;

  // Count cycles of the walk and note its beat count
  logic [15:0] walk_cycles;
  logic [BOL_BP_BEATS_W-1:0] walk_beats;
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      walk_cycles <= 16'd0;
    end else if (busy) begin
      walk_cycles <= walk_cycles + 16'd1;
    end
    if (start) begin
      walk_beats <= beats;
    end
  end

  done_pulse :
  assert property (@(posedge clk) disable iff (!checking) done |=> !done);
  done_ends_walk :
  assert property (@(posedge clk) disable iff (!checking) done |-> !busy);
  walk_bounded :
  assert property (@(posedge clk) disable iff (!checking) busy |-> walk_cycles < WALK_LIMIT);
  reads_while_busy :
  assert property (@(posedge clk) disable iff (!checking)
      (sched_rd_en || place_rd_en) |-> busy);
  one_read_port :
  assert property (@(posedge clk) disable iff (!checking) !(sched_rd_en && place_rd_en));
  slot_in_table :
  assert property (@(posedge clk) disable iff (!checking)
      place_rd_en |-> {1'b0, place_rd_slot} < MAX_QUBITS);
  beat_in_schedule :
  assert property (@(posedge clk) disable iff (!checking)
      sched_rd_en |-> {1'b0, sched_rd_beat} < walk_beats);
  empty_schedule_quiet :
  assert property (@(posedge clk) disable iff (!checking)
      busy && walk_beats == '0 |-> !sched_rd_en && !place_rd_en);
  kind_known :
  assert property (@(posedge clk) disable iff (!checking) done && violation_valid |->
      (violation_kind == BOL_VIOL_PLACEMENT && violation_detail <= BOL_PLACE_MISSING) ||
      (violation_kind == BOL_VIOL_SCHEDULE && violation_detail <= BOL_SCHED_OPEN_END));

endmodule

bind bol_bp_check bol_bp_check_chk #(
    .MAX_QUBITS(MAX_QUBITS)
) u_bp_check_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .beats(beats),
    .sched_rd_en(sched_rd_en),
    .sched_rd_beat(sched_rd_beat),
    .place_rd_en(place_rd_en),
    .place_rd_slot(place_rd_slot),
    .busy(busy),
    .done(done),
    .violation_valid(violation_valid),
    .violation_kind(violation_kind),
    .violation_detail(violation_detail)
);
