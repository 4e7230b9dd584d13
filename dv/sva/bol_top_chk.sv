// Top-level port and round start checker

module bol_top_chk #(
    parameter integer REG_ADDR_W = 8,
    parameter integer AXIS_W = 64,
    parameter integer SYN_USER_W = 1,
    parameter integer COR_USER_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    input logic [AXIS_W-1:0] s_axis_syn_tdata,
    input logic s_axis_syn_tlast,
    input logic [SYN_USER_W-1:0] s_axis_syn_tuser,
    input logic s_axis_syn_tvalid,
    input logic s_axis_syn_tready,

    input logic [AXIS_W-1:0] m_axis_cor_tdata,
    input logic m_axis_cor_tlast,
    input logic [COR_USER_W-1:0] m_axis_cor_tuser,
    input logic m_axis_cor_tvalid,
    input logic m_axis_cor_tready,

    input logic round_valid,
    input logic readout_start,
    input logic lane_start,
    input logic x_round_start,
    input logic z_round_start,
    input logic x_idle,
    input logic z_idle,

    input logic top_rst_n,
    input logic lane_frame_clear,
    input logic [1:0] lane_kind,
    input logic lane_window,
    input logic window_pending,
    input logic window_reg,
    input logic x_round_window,
    input logic z_round_window
);

  localparam logic [1:0] ROUND_DECODE = 2'd0;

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

  // Stream ports
  bol_axis_chk #(
      .DATA_W(AXIS_W),
      .USER_W(SYN_USER_W),
      .SOURCE_IS_DUT(1'b0)
  ) u_syn_chk (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_axis_syn_tdata),
      .tlast(s_axis_syn_tlast),
      .tuser(s_axis_syn_tuser),
      .tvalid(s_axis_syn_tvalid),
      .tready(s_axis_syn_tready)
  );

  bol_axis_chk #(
      .DATA_W(AXIS_W),
      .USER_W(COR_USER_W),
      .SOURCE_IS_DUT(1'b1)
  ) u_cor_chk (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_axis_cor_tdata),
      .tlast(m_axis_cor_tlast),
      .tuser(m_axis_cor_tuser),
      .tvalid(m_axis_cor_tvalid),
      .tready(m_axis_cor_tready)
  );

  // Register port, valid held until ready
  axil_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("%m: AW valid or address changed before awready");

  axil_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("%m: W valid or payload changed before wready");

  axil_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("%m: bvalid or bresp changed before bready");

  axil_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("%m: AR valid or address changed before arready");

  axil_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("%m: rvalid or read payload changed before rready");

  // Register port in reset
  axil_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid)
  else $error("%m: register port ready or response valid high in reset");

  axil_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("%m: register port handshake unknown");

  // Count register transfers
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 32'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 32'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 32'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 32'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Answer only accepted requests
  axil_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axil_bvalid |-> aw_count > b_count && w_count > b_count)
  else $error("%m: write response without an accepted address and data");

  axil_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_rvalid |-> ar_count > r_count)
  else $error("%m: read response without an accepted address");

  // Start both lanes together and only when clean
  // The lanes see a start BOL_BORDER_IN cycles after the shared units
  // issue it, both in the same cycle.
  lanes_start_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) x_round_start == z_round_start)
  else $error("%m: lanes started rounds in different cycles");

  // The shared units run for a cycle after rst_n falls, and their reset
  // drops a start made in that cycle, so the checks that follow a start
  // into later cycles use top_rst_n.
  start_crosses_border :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen) lane_start |-> ##2 x_round_start)
  else $error("%m: a round start did not reach the lanes two cycles later");

  start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_start |-> x_idle && z_idle)
  else $error("%m: round started on a busy lane");

  // The readout decoder starts the lanes after its walk, when the ingest
  // may hold no round
  start_only_with_round :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_start |-> round_valid || readout_start)
  else $error("%m: round started with no round waiting");

  // A lane still idle after a start would take the next buffered round too
  lanes_leave_idle :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen) lane_start |=> !x_idle && !z_idle)
  else $error("%m: a lane was still idle in the cycle after a round start");

  // Carry one window to both lanes with each start
  lanes_same_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      x_round_start |-> x_round_window == z_round_window)
  else $error("%m: the lanes started a round with different windows");

  window_crosses_border :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen)
      lane_start |-> ##2 x_round_window == $past(
      lane_window, 2
  ))
  else $error("%m: a round reached the lanes with another window than it was started with");

  start_carries_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lane_start |-> lane_window == (window_reg && lane_kind == ROUND_DECODE))
  else $error("%m: a round started with a window other than the effective one");

  // Change the effective window only at a frame clear
  // The shared units leave reset after the port, so these use their reset.
  window_only_at_clear :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen)
      !lane_frame_clear |=> $stable(
      window_reg
  ))
  else $error("%m: the effective window changed without a frame clear");

  window_loads_pending :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen)
      lane_frame_clear |=> window_reg == $past(
      window_pending
  ))
  else $error("%m: a frame clear did not apply the pending window");

  // Keep every start clear of a frame clear, so it sees the loaded window
  no_start_at_clear :
  assert property (@(posedge clk) disable iff (!top_rst_n || !reset_seen)
      lane_frame_clear |-> !lane_start)
  else $error("%m: a round started in the cycle of a frame clear");

endmodule

bind bol_top bol_top_chk #(
    .REG_ADDR_W(BOL_REG_ADDR_W),
    .AXIS_W(BOL_AXIS_W),
    .SYN_USER_W(BOL_SYN_USER_W),
    .COR_USER_W(BOL_COR_USER_W)
) u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axis_syn_tdata(s_axis_syn_tdata),
    .s_axis_syn_tlast(s_axis_syn_tlast),
    .s_axis_syn_tuser(s_axis_syn_tuser),
    .s_axis_syn_tvalid(s_axis_syn_tvalid),
    .s_axis_syn_tready(s_axis_syn_tready),
    .m_axis_cor_tdata(m_axis_cor_tdata),
    .m_axis_cor_tlast(m_axis_cor_tlast),
    .m_axis_cor_tuser(m_axis_cor_tuser),
    .m_axis_cor_tvalid(m_axis_cor_tvalid),
    .m_axis_cor_tready(m_axis_cor_tready),
    .round_valid(round_valid),
    .readout_start(ro_lane_start),
    .lane_start(lane_start),
    .x_round_start(u_x_lane.u_lane.round_start),
    .z_round_start(u_z_lane.u_lane.round_start),
    .x_idle(x_idle),
    .z_idle(z_idle),
    .top_rst_n(top_rst_n),
    .lane_frame_clear(lane_frame_clear),
    .lane_kind(lane_kind),
    .lane_window(lane_window),
    .window_pending(window_pending),
    .window_reg(window_reg),
    .x_round_window(u_x_lane.u_lane.round_window),
    .z_round_window(u_z_lane.u_lane.round_window)
);

// Table loader checker
// It is bound at the top to see the port's reset, which leads the loader's
// registered top_rst_n by a cycle.
bind bol_top bol_table_loader_chk #(
    .AXI_ID_W(AXI_ID_W)
) u_table_loader_chk (
    .clk(clk),
    .rst_n(top_rst_n),
    .port_rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(table_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(table_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(table_bvalid),
    .s_axi_bready(s_axi_bready),
    .clear_start(clear_start),
    .clear_busy(clear_busy),
    .load_mode(load_mode),
    .commit_done(commit_done),
    .tbl_wr_valid(tbl_wr_valid),
    .ext_wr_valid(ext_wr_valid),
    .chk_start(chk_start)
);
