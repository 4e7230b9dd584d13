// Host register file and table loader pair

module host_loader_pair (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_rready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_bready,
    quiet,
    clear_busy,
    ev_round,
    ev_overrun,
    ev_framing,
    ev_no_code,
    ev_deadline_x,
    ev_deadline_z,
    ev_readout_done,
    ev_readout_limit_x,
    ev_readout_limit_z,
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    params,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    ingest_hold,
    clear_start,
    load_mode,
    code_valid,
    frame_clear,
    irq,
    tables_touched,
    commit_request,
    commit_unwritten,
    violation_valid,
    violation,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data
);

  parameter integer MAX_QUBITS = 512;
  parameter integer MAX_GENS = 256;
  parameter integer NUM_ENGINES = 2;
  parameter integer AXI_ID_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  input wire [32-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  input wire s_axil_bready;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  input wire s_axil_rready;
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input wire [8-1:0] s_axi_awlen;
  input wire [3-1:0] s_axi_awsize;
  input wire [2-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  input wire [64-1:0] s_axi_wdata;
  input wire [8-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  input wire s_axi_bready;
  input wire quiet;
  input wire clear_busy;
  input wire ev_round;
  input wire ev_overrun;
  input wire ev_framing;
  input wire ev_no_code;
  input wire ev_deadline_x;
  input wire ev_deadline_z;
  input wire ev_readout_done;
  input wire ev_readout_limit_x;
  input wire ev_readout_limit_z;
  output wire s_axil_awready;
  output wire s_axil_wready;
  output wire [2-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  output wire s_axil_arready;
  output wire [32-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  output wire s_axi_awready;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  output wire [BOL_PARAMS_W-1:0] params;
  output wire [BOL_NQ_W-1:0] num_qubits;
  output wire [BOL_NG_W-1:0] x_gens;
  output wire [BOL_NG_W-1:0] z_gens;
  output wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire ingest_hold;
  output wire clear_start;
  output wire load_mode;
  output wire code_valid;
  output wire frame_clear;
  output wire irq;
  output wire tables_touched;
  output wire commit_request;
  output wire commit_unwritten;
  output wire violation_valid;
  output wire [32-1:0] violation;
  output wire [2-1:0] tbl_wr_valid;
  output wire [2-1:0] tbl_wr_table;
  output wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  output wire [BOL_ENTRY_W-1:0] tbl_wr_data;

  // Kept inside, as in bol_top, because the register file reads the
  // verdict only in the cycle of its strobe
  wire commit_done;
  wire commit_violation;

  bol_host_regs #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP(0),
      .HAS_READOUT(0)
  ) u_host_regs (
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
      .params(params),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
      .ingest_hold(ingest_hold),
      .quiet(quiet),
      .clear_start(clear_start),
      .clear_busy(clear_busy),
      .load_mode(load_mode),
      .tables_touched(tables_touched),
      .commit_request(commit_request),
      .commit_done(commit_done),
      .commit_violation(commit_violation),
      .commit_unwritten(commit_unwritten),
      .violation_valid(violation_valid),
      .violation(violation),
      .code_valid(code_valid),
      .frame_clear(frame_clear),
      .ev_round(ev_round),
      .ev_overrun(ev_overrun),
      .ev_framing(ev_framing),
      .ev_no_code(ev_no_code),
      .ev_deadline_x(ev_deadline_x),
      .ev_deadline_z(ev_deadline_z),
      .ev_readout_done(ev_readout_done),
      .ev_readout_limit_x(ev_readout_limit_x),
      .ev_readout_limit_z(ev_readout_limit_z),
      .irq(irq)
  );

  bol_table_loader #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .AXI_ID_W(AXI_ID_W)
  ) u_table_loader (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .load_mode(load_mode),
      .clear_start(clear_start),
      .clear_busy(clear_busy),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
      .tables_touched(tables_touched),
      .commit_request(commit_request),
      .commit_done(commit_done),
      .commit_violation(commit_violation),
      .commit_unwritten(commit_unwritten),
      .violation_valid(violation_valid),
      .violation(violation),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data)
  );

endmodule
