// Table loader handshake checker

module bol_table_loader_chk (
    clk,
    rst_n,
    port_rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    clear_start,
    clear_busy,
    load_mode,
    commit_done,
    tbl_wr_valid,
    ext_wr_valid,
    chk_start
);

  parameter integer AXI_ID_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic port_rst_n;
  input logic [AXI_ID_W-1:0] s_axi_awid;
  input logic [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input logic [8-1:0] s_axi_awlen;
  input logic [3-1:0] s_axi_awsize;
  input logic [2-1:0] s_axi_awburst;
  input logic s_axi_awvalid;
  input logic s_axi_awready;
  input logic [64-1:0] s_axi_wdata;
  input logic [8-1:0] s_axi_wstrb;
  input logic s_axi_wlast;
  input logic s_axi_wvalid;
  input logic s_axi_wready;
  input logic [AXI_ID_W-1:0] s_axi_bid;
  input logic [2-1:0] s_axi_bresp;
  input logic s_axi_bvalid;
  input logic s_axi_bready;
  input logic clear_start;
  input logic clear_busy;
  input logic load_mode;
  input logic commit_done;
  input logic [2-1:0] tbl_wr_valid;
  input logic ext_wr_valid;
  input logic [2-1:0] chk_start;

  // Hold the checks off until the first reset, since the state before it
  // is random in simulation.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = rst_n && reset_seen;

  // Judge the master only while its port is out of reset
  // At the top the loader's reset follows the port's by a cycle, and the
  // master drops its valids in the port's first reset cycle.
  wire master_checking = checking && port_rst_n;

  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire w_fire = s_axi_wvalid && s_axi_wready;
  wire b_fire = s_axi_bvalid && s_axi_bready;

  // Track open burst
  logic burst_open;
  logic last_seen;
  logic [7:0] burst_len;
  logic [7:0] beat_count;
  logic drop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      burst_open <= 1'b0;
      last_seen  <= 1'b0;
      burst_len  <= 8'd0;
      beat_count <= 8'd0;
      drop_seen  <= 1'b0;
    end else begin
      if (aw_fire) begin
        burst_open <= 1'b1;
        burst_len  <= s_axi_awlen;
        beat_count <= 8'd0;
        drop_seen  <= 1'b0;
      end
      if (w_fire) begin
        beat_count <= beat_count + 8'd1;
        if (!load_mode || (s_axi_wstrb != 8'hFF)) begin
          drop_seen <= 1'b1;
        end
        if (s_axi_wlast) begin
          last_seen <= 1'b1;
        end
      end
      if (b_fire) begin
        burst_open <= 1'b0;
        last_seen  <= 1'b0;
      end
    end
  end

  // Master holds address and data
  aw_held :
  assert property (@(posedge clk) disable iff (!master_checking)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid);
  aw_stable :
  assert property (@(posedge clk) disable iff (!master_checking) s_axi_awvalid && !s_axi_awready |=> $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  w_held :
  assert property (@(posedge clk) disable iff (!master_checking)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid);
  w_stable :
  assert property (@(posedge clk) disable iff (!master_checking) s_axi_wvalid && !s_axi_wready |=> $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));
  wlast_on_count :
  assert property (@(posedge clk) disable iff (!master_checking)
      w_fire |-> (s_axi_wlast == (beat_count == burst_len)));

  // Slave holds the response
  b_held :
  assert property (@(posedge clk) disable iff (!checking)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid);
  b_stable :
  assert property (@(posedge clk) disable iff (!checking) s_axi_bvalid && !s_axi_bready |=> $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  b_error_on_drop :
  assert property (@(posedge clk) disable iff (!checking)
      s_axi_bvalid && drop_seen |-> s_axi_bresp == 2'b10);
  b_after_last :
  assert property (@(posedge clk) disable iff (!checking) s_axi_bvalid |-> last_seen);

  // One burst at a time
  one_burst :
  assert property (@(posedge clk) disable iff (!checking) burst_open |-> !s_axi_awready);
  w_inside_burst :
  assert property (@(posedge clk) disable iff (!checking) s_axi_wready |-> burst_open && !last_seen);

  // Port closed while clearing and in reset
  aw_closed_clearing :
  assert property (@(posedge clk) disable iff (!checking)
      (clear_start || clear_busy) |-> !s_axi_awready);
  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_bvalid);

  // Table writes
  write_one_lane :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(tbl_wr_valid));
  write_not_clearing :
  assert property (@(posedge clk) disable iff (!checking) (|tbl_wr_valid) |-> !clear_busy);
  ext_not_clearing :
  assert property (@(posedge clk) disable iff (!checking) ext_wr_valid |-> !clear_busy);
  one_write_bus :
  assert property (@(posedge clk) disable iff (!checking) !(ext_wr_valid && (|tbl_wr_valid)));

  // Lane checks start together, once per commit
  check_start_both :
  assert property (@(posedge clk) disable iff (!checking) (|chk_start) |-> (&chk_start));
  check_start_pulse :
  assert property (@(posedge clk) disable iff (!checking) (|chk_start) |=> !(|chk_start));
  check_start_in_load_mode :
  assert property (@(posedge clk) disable iff (!checking) (|chk_start) |-> load_mode);
  commit_done_pulse :
  assert property (@(posedge clk) disable iff (!checking) commit_done |=> !commit_done);

endmodule
