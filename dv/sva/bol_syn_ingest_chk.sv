// Syndrome ingest soft port checker

module bol_syn_ingest_chk #(
    parameter integer HAS_SOFT = 0,
    parameter integer AXIS_W = 64,
    parameter integer NG_W = 11,
    parameter integer PARAMS_W = 188,
    parameter integer SOFT_BIT = 75,
    parameter integer SOFT_INDEX_W = 6,
    parameter integer WORD_BITS = 64,
    parameter integer CLASSES_PER_BEAT = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [AXIS_W-1:0] tdata,
    input logic tlast,
    input logic tuser,
    input logic tvalid,
    input logic tready,
    input logic [PARAMS_W-1:0] params,
    input logic [NG_W-1:0] x_checks,
    input logic [NG_W-1:0] z_checks,
    input logic round_valid,
    input logic [1:0] round_kind,
    input logic [PARAMS_W-1:0] round_params,
    input logic ev_framing,
    input logic soft_valid_x,
    input logic soft_valid_z,
    input logic soft_buffer,
    input logic [SOFT_INDEX_W-1:0] soft_index,
    input logic [AXIS_W-1:0] soft_data
);

  localparam logic [1:0] ROUND_READOUT = 2'd3;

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

  // Frame geometry as the ingest sees it, one cycle behind the inputs
  int x_hard;
  int z_hard;
  int x_soft;
  int z_soft;

  always_ff @(posedge clk) begin
    x_hard <= (int'(x_checks) + WORD_BITS - 1) / WORD_BITS;
    z_hard <= (int'(z_checks) + WORD_BITS - 1) / WORD_BITS;
    x_soft <= (int'(x_checks) + CLASSES_PER_BEAT - 1) / CLASSES_PER_BEAT;
    z_soft <= (int'(z_checks) + CLASSES_PER_BEAT - 1) / CLASSES_PER_BEAT;
  end

  // Follow the frames on the stream
  logic beat;
  logic in_frame;
  logic frame_soft;
  logic closed_soft;
  logic fill_buffer;
  int   position;
  logic beat_soft;
  int   beat_position;
  logic expect_x;
  logic expect_z;
  int   expect_index;

  assign beat = tvalid && tready;
  assign beat_soft = in_frame ? frame_soft : (HAS_SOFT != 0) && params[SOFT_BIT] && !tuser;
  assign beat_position = in_frame ? position : 0;
  assign expect_x = beat && beat_soft && beat_position >= x_hard + z_hard &&
      beat_position < x_hard + z_hard + x_soft;
  assign expect_z = beat && beat_soft && beat_position >= x_hard + z_hard + x_soft &&
      beat_position < x_hard + z_hard + x_soft + z_soft;
  assign expect_index = expect_z ? beat_position - (x_hard + z_hard + x_soft) :
      beat_position - (x_hard + z_hard);

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      in_frame <= 1'b0;
      frame_soft <= 1'b0;
      closed_soft <= 1'b0;
      fill_buffer <= 1'b0;
      position <= 0;
    end else if (beat) begin
      in_frame   <= !tlast;
      frame_soft <= beat_soft;
      position   <= beat_position + 1;
      if (tlast) begin
        closed_soft <= beat_soft;
        fill_buffer <= !fill_buffer;
      end
    end
  end

  // Present each soft beat once, the cycle after it is accepted
  soft_x_when_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) soft_valid_x == $past(
      expect_x
  ))
  else $error("%m: X soft beat presented where none was expected, or an expected one missing");

  soft_z_when_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) soft_valid_z == $past(
      expect_z
  ))
  else $error("%m: Z soft beat presented where none was expected, or an expected one missing");

  soft_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(soft_valid_x && soft_valid_z))
  else $error("%m: soft beat presented to both lanes at once");

  // Stay inside the lane's section
  soft_x_index_in_section :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_valid_x |-> int'(soft_index) < x_soft)
  else $error("%m: X soft beat index %0d past the section of %0d beats", soft_index, x_soft);

  soft_z_index_in_section :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_valid_z |-> int'(soft_index) < z_soft)
  else $error("%m: Z soft beat index %0d past the section of %0d beats", soft_index, z_soft);

  // Carry the accepted beat, its index and its buffer
  soft_beat_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_valid_x || soft_valid_z |-> int'(soft_index) == $past(
      expect_index
  ) && soft_data == $past(
      tdata
  ) && soft_buffer == $past(
      fill_buffer
  ))
  else $error("%m: soft beat with the wrong index, data or buffer");

  // Never mark a readout soft, and never build soft without HAS_SOFT
  if (HAS_SOFT != 0) begin : g_soft
    readout_not_soft :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        round_valid && round_kind == ROUND_READOUT |-> !round_params[SOFT_BIT])
    else $error("%m: readout round with its soft flag set");

    // Cover soft frames only where they can arrive
    cp_soft_frame_framing :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) ev_framing && closed_soft);

    cp_readout_while_soft :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        beat && !in_frame && params[SOFT_BIT] && tuser);
  end else begin : g_no_soft
    no_soft_beat_without_soft :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !soft_valid_x && !soft_valid_z)
    else $error("%m: soft beat presented in a build without soft reliabilities");
  end

endmodule

bind bol_syn_ingest bol_syn_ingest_chk #(
    .HAS_SOFT(HAS_SOFT),
    .AXIS_W(BOL_AXIS_W),
    .NG_W(BOL_NG_W),
    .PARAMS_W(BOL_PARAMS_W),
    .SOFT_BIT(BOL_PRM_SOFT_BIT),
    .SOFT_INDEX_W(BOL_SOFT_INDEX_W),
    .WORD_BITS(BOL_AXIS_W),
    .CLASSES_PER_BEAT(BOL_CLASSES_PER_BEAT)
) u_syn_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tdata(s_axis_syn_tdata),
    .tlast(s_axis_syn_tlast),
    .tuser(s_axis_syn_tuser[0]),
    .tvalid(s_axis_syn_tvalid),
    .tready(s_axis_syn_tready),
    .params(params),
    .x_checks(x_checks),
    .z_checks(z_checks),
    .round_valid(round_valid),
    .round_kind(round_kind),
    .round_params(round_params),
    .ev_framing(ev_framing),
    .soft_valid_x(soft_valid_x),
    .soft_valid_z(soft_valid_z),
    .soft_buffer(soft_buffer),
    .soft_index(soft_index),
    .soft_data(soft_data)
);
