// Correction output readout checker

module bol_cor_output_chk (
    clk,
    rst_n,
    x_push,
    x_kind,
    z_push,
    z_kind,
    x_pop,
    x_has_status,
    x_head_kind,
    z_pop,
    z_has_status,
    z_head_kind,
    ro_beats,
    ro_valid,
    ro_data,
    ro_lane,
    ro_ready,
    parity_left
);

  parameter integer HAS_READOUT = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic x_push;
  input logic [1:0] x_kind;
  input logic z_push;
  input logic [1:0] z_kind;
  input logic x_pop;
  input logic x_has_status;
  input logic [1:0] x_head_kind;
  input logic z_pop;
  input logic z_has_status;
  input logic [1:0] z_head_kind;
  input logic [2:0] ro_beats;
  input logic ro_valid;
  input logic [BOL_AXIS_W-1:0] ro_data;
  input logic ro_lane;
  input logic ro_ready;
  input logic [3:0] parity_left;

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

  wire ro_fire = ro_valid && ro_ready;
  wire parity_phase = parity_left != 4'd0;

  // Remember the kind of the X status that opened the round close
  logic [1:0] x_status_kind;
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      x_status_kind <= BOL_BEAT_STATUS;
    end else if (x_pop && x_has_status) begin
      x_status_kind <= x_head_kind;
    end
  end

  // Lanes push only correction and status beats
  no_readout_kind_pushed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(x_push && x_kind == BOL_BEAT_READOUT) && !(z_push && z_kind == BOL_BEAT_READOUT))
  else $error("%m: a lane pushed a beat of the readout kind");

  if (HAS_READOUT == 0) begin : g_no_readout
    no_readout_status :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(x_push && x_kind == BOL_BEAT_STATUS_READOUT) &&
        !(z_push && z_kind == BOL_BEAT_STATUS_READOUT))
    else $error("%m: readout status pushed in a build without readout");
  end

  // Both status beats of a round are of one kind
  status_kinds_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      z_pop && z_has_status |-> z_head_kind == x_status_kind)
  else $error("%m: Z status kind %0d closes a round opened by X status kind %0d", z_head_kind,
                x_status_kind);

  // Parity beats own the port until the last one
  ready_only_for_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ro_ready |-> parity_phase)
  else $error("%m: ro_ready outside the parity beats");

  no_lane_beat_in_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) parity_phase |-> !x_pop && !z_pop)
  else $error("%m: a lane beat left during the parity beats");

  parity_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) parity_left <= 4'(2 * ro_beats))
  else $error("%m: %0d parity beats left with ro_beats %0d", parity_left, ro_beats);

  // X lane parity beats come first
  parity_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ro_fire |-> ro_lane == (parity_left <= 4'(ro_beats)))
  else $error("%m: parity beat of lane %0d with %0d left", ro_lane, parity_left);

  // Source holds a parity beat until it is taken
  ro_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ro_valid && !ro_ready |=> ro_valid)
  else $error("%m: ro_valid dropped before ro_ready");

  ro_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ro_valid && !ro_ready |=> $stable(
      {ro_data, ro_lane}
  ))
  else $error("%m: parity beat changed while waiting");

endmodule

bind bol_cor_output bol_cor_output_chk #(
    .HAS_READOUT(HAS_READOUT)
) u_cor_output_chk (
    .clk(clk),
    .rst_n(rst_n),
    .x_push(x_push),
    .x_kind(x_kind),
    .z_push(z_push),
    .z_kind(z_kind),
    .x_pop(x_pop),
    .x_has_status(x_has_status),
    .x_head_kind(x_head_kind),
    .z_pop(z_pop),
    .z_has_status(z_has_status),
    .z_head_kind(z_head_kind),
    .ro_beats(ro_beats),
    .ro_valid(ro_valid),
    .ro_data(ro_data),
    .ro_lane(ro_lane),
    .ro_ready(ro_ready),
    .parity_left(parity_left_reg)
);
