// AXI4-Stream handshake checker

module bol_axis_chk #(
    parameter integer DATA_W = 64,
    parameter integer USER_W = 1,
    // 1 when the block drives tvalid, 0 when it drives tready
    parameter bit SOURCE_IS_DUT = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [DATA_W-1:0] tdata,
    input logic tlast,
    input logic [USER_W-1:0] tuser,
    input logic tvalid,
    input logic tready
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

  // Hold valid and payload until ready
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid && !tready |=> tvalid)
  else $error("%m: tvalid dropped before tready");

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("%m: payload changed while tvalid was high and tready low");

  // Keep handshake known
  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown({tvalid, tready}))
  else $error("%m: tvalid or tready unknown");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid |-> !$isunknown(
      {tdata, tlast, tuser}
  ))
  else $error("%m: payload unknown while tvalid is high");

  // Stay quiet in reset
  no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("%m: tvalid high in reset");

  if (!SOURCE_IS_DUT) begin : g_sink
    no_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tready)
    else $error("%m: tready high in reset");
  end

endmodule
