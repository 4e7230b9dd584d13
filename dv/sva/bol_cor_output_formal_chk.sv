// Correction output order checker

module bol_cor_output_formal_chk #(
    parameter integer HAS_READOUT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] m_axis_cor_tdata,
    input logic m_axis_cor_tlast,
    input logic [2:0] m_axis_cor_tuser,
    input logic m_axis_cor_tvalid,
    input logic m_axis_cor_tready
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

  `include "bol_defs.vh"

  wire handshake = m_axis_cor_tvalid && m_axis_cor_tready;
  wire out_z = m_axis_cor_tuser[2];
  wire [1:0] out_kind = m_axis_cor_tuser[1:0];
  wire lane_status = handshake && out_kind == BOL_BEAT_STATUS;

  // X status sent and the Z status not yet
  logic x_status_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      x_status_ahead <= 1'b0;
    end else if (lane_status) begin
      x_status_ahead <= !out_z;
    end
  end

  a_correction_before_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      handshake && out_kind == BOL_BEAT_CORRECTION |-> !x_status_ahead)
  else $error("%m: correction beat between the X and Z status beats");

  a_x_status_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_status && !out_z |-> !x_status_ahead)
  else $error("%m: X status beat before the Z status of the previous round");

  a_z_status_second :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_status && out_z |-> x_status_ahead)
  else $error("%m: Z status beat without the X status before it");

  a_readout_after_close :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      handshake && out_kind == BOL_BEAT_READOUT |-> !x_status_ahead)
  else $error("%m: readout beat before the round closed");

  // Only a round close carries tlast, and every close does unless parity
  // beats of a readout follow it
  a_last_on_close :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      handshake && m_axis_cor_tlast |-> lane_status && out_z || out_kind == BOL_BEAT_READOUT)
  else $error("%m: tlast on a beat of kind %0d", out_kind);

  if (HAS_READOUT == 0) begin : g_no_readout
    a_close_has_last :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_status && out_z |-> m_axis_cor_tlast)
    else $error("%m: Z status beat without tlast");
  end

endmodule

bind bol_cor_output bol_cor_output_formal_chk #(
    .HAS_READOUT(HAS_READOUT)
) u_cor_output_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_cor_tdata(m_axis_cor_tdata),
    .m_axis_cor_tlast(m_axis_cor_tlast),
    .m_axis_cor_tuser(m_axis_cor_tuser),
    .m_axis_cor_tvalid(m_axis_cor_tvalid),
    .m_axis_cor_tready(m_axis_cor_tready)
);
