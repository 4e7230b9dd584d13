// Bollard-SSF top level

module bol_top (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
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
    s_axis_syn_tdata,
    s_axis_syn_tlast,
    s_axis_syn_tuser,
    s_axis_syn_tvalid,
    s_axis_syn_tready,
    m_axis_cor_tdata,
    m_axis_cor_tlast,
    m_axis_cor_tuser,
    m_axis_cor_tvalid,
    m_axis_cor_tready,
    irq
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer AXI_ID_W = 4;

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_X = 0;
  localparam integer LANE_Z = 1;

  input wire clk;
  input wire rst_n;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [32-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [2-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [32-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input wire [8-1:0] s_axi_awlen;
  input wire [3-1:0] s_axi_awsize;
  input wire [2-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [64-1:0] s_axi_wdata;
  input wire [8-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [BOL_AXIS_W-1:0] s_axis_syn_tdata;
  input wire s_axis_syn_tlast;
  input wire [BOL_SYN_USER_W-1:0] s_axis_syn_tuser;
  input wire s_axis_syn_tvalid;
  output wire s_axis_syn_tready;
  output wire [BOL_AXIS_W-1:0] m_axis_cor_tdata;
  output wire m_axis_cor_tlast;
  output wire [BOL_COR_USER_W-1:0] m_axis_cor_tuser;
  output wire m_axis_cor_tvalid;
  input wire m_axis_cor_tready;
  output wire irq;

  // Registers and load control
  wire [BOL_PARAMS_W-1:0] params;
  wire [BOL_NQ_W-1:0] num_qubits;
  wire [BOL_NG_W-1:0] x_gens;
  wire [BOL_NG_W-1:0] z_gens;
  wire ingest_hold;
  wire clear_start;
  wire clear_busy;
  wire load_mode;
  wire tables_touched;
  wire commit_request;
  wire commit_done;
  wire commit_violation;
  wire commit_unwritten;
  wire violation_valid;
  wire [32-1:0] violation;
  wire code_valid;
  wire frame_clear;

  // Table write bus
  wire [2-1:0] tbl_wr_valid;
  wire [2-1:0] tbl_wr_table;
  wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  wire [BOL_ENTRY_W-1:0] tbl_wr_data;

  // BP tables and their commit check
  // Without BP the lanes leave the extended table bus unread and answer the
  // commit check at once with no violation.
  wire [BOL_BP_BEATS_W-1:0] x_bp_beats;
  wire [BOL_BP_BEATS_W-1:0] z_bp_beats;
  wire ext_wr_valid;
  wire ext_wr_lane;
  wire [2-1:0] ext_wr_sub;
  wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  wire x_ext_wr_valid;
  wire z_ext_wr_valid;
  wire [2-1:0] chk_start;
  wire [2-1:0] chk_done;
  wire [2-1:0] chk_violation_valid;
  wire [2*4-1:0] chk_violation_kind;
  wire [2*4-1:0] chk_violation_detail;
  wire [2*BOL_VREG_ENTRY_W-1:0] chk_violation_entry;

  // Rounds
  wire ingest_empty;
  wire round_valid;
  wire round_take;
  wire [2-1:0] round_kind;
  wire [BOL_ROUND_W-1:0] round_number;
  wire [BOL_PARAMS_W-1:0] round_params;
  wire [BOL_CYCLES_W-1:0] round_elapsed;
  wire [MAX_GENS-1:0] round_syn_x;
  wire [MAX_GENS-1:0] round_syn_z;
  wire ev_round;
  wire ev_overrun;
  wire ev_framing;
  wire ev_no_code;

  // Lanes
  wire x_clear_busy;
  wire z_clear_busy;
  wire x_idle;
  wire z_idle;
  wire x_cor_push;
  wire z_cor_push;
  wire [BOL_AXIS_W-1:0] x_cor_beat;
  wire [BOL_AXIS_W-1:0] z_cor_beat;
  wire [2-1:0] x_cor_kind;
  wire [2-1:0] z_cor_kind;
  wire [BOL_COR_ROOM_W-1:0] x_cor_room;
  wire [BOL_COR_ROOM_W-1:0] z_cor_room;
  wire x_deadline_stop;
  wire z_deadline_stop;
  wire x_bp_fault;
  wire z_bp_fault;

  reg quiet_reg;
  wire quiet_next;

  // Start rounds in lockstep
  assign round_take = round_valid & x_idle & z_idle;

  assign clear_busy = x_clear_busy | z_clear_busy;

  // Steer extended table writes to their lane
  assign x_ext_wr_valid = ext_wr_valid & ~ext_wr_lane;
  assign z_ext_wr_valid = ext_wr_valid & ext_wr_lane;

  // Register quiet
  // A first beat accepted in this cycle leaves the ingest non-empty only from
  // the next cycle, so it is masked here. Without it the registered flag
  // would report quiet for one cycle after a frame had begun.
  assign quiet_next = ingest_empty & ~round_valid & x_idle & z_idle &
      ~(s_axis_syn_tvalid & s_axis_syn_tready);

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= 1'b0;
    end else begin
      quiet_reg <= quiet_next;
    end
  end

  bol_host_regs #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP(HAS_BP),
      .HAS_READOUT(HAS_READOUT)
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
      .x_bp_beats(x_bp_beats),
      .z_bp_beats(z_bp_beats),
      .ingest_hold(ingest_hold),
      .quiet(quiet_reg),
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
      .ev_deadline_x(x_deadline_stop),
      .ev_deadline_z(z_deadline_stop),
      .ev_bp_fault(x_bp_fault | z_bp_fault),
      .irq(irq)
  );

  bol_table_loader #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .AXI_ID_W(AXI_ID_W),
      .HAS_BP(HAS_BP)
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
      .tbl_wr_data(tbl_wr_data),
      .ext_wr_valid(ext_wr_valid),
      .ext_wr_lane(ext_wr_lane),
      .ext_wr_sub(ext_wr_sub),
      .ext_wr_index(ext_wr_index),
      .ext_wr_data(ext_wr_data),
      .chk_start(chk_start),
      .chk_done(chk_done),
      .chk_violation_valid(chk_violation_valid),
      .chk_violation_kind(chk_violation_kind),
      .chk_violation_detail(chk_violation_detail),
      .chk_violation_entry(chk_violation_entry)
  );

  // The X lane reads the Z checks and the Z lane the X checks
  bol_syn_ingest #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .HAS_READOUT(HAS_READOUT)
  ) u_syn_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_syn_tdata(s_axis_syn_tdata),
      .s_axis_syn_tlast(s_axis_syn_tlast),
      .s_axis_syn_tuser(s_axis_syn_tuser),
      .s_axis_syn_tvalid(s_axis_syn_tvalid),
      .s_axis_syn_tready(s_axis_syn_tready),
      .params(params),
      .code_valid(code_valid),
      .ingest_hold(ingest_hold),
      .num_qubits(num_qubits),
      .x_checks(z_gens),
      .z_checks(x_gens),
      .empty(ingest_empty),
      .round_valid(round_valid),
      .round_take(round_take),
      .round_kind(round_kind),
      .round_number(round_number),
      .round_params(round_params),
      .round_elapsed(round_elapsed),
      .round_syn_x(round_syn_x),
      .round_syn_z(round_syn_z),
      .ev_round(ev_round),
      .ev_overrun(ev_overrun),
      .ev_framing(ev_framing),
      .ev_no_code(ev_no_code)
  );

  bol_lane #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP(HAS_BP),
      .LANE(LANE_X)
  ) u_x_lane (
      .clk(clk),
      .rst_n(rst_n),
      .num_qubits(num_qubits),
      .num_gens(x_gens),
      .num_checks(z_gens),
      .tbl_wr_valid(tbl_wr_valid[LANE_X]),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .tbl_clear(clear_start),
      .tbl_clear_busy(x_clear_busy),
      .frame_clear(frame_clear),
      .round_start(round_take),
      .round_kind(round_kind),
      .round_number(round_number),
      .round_params(round_params),
      .round_elapsed(round_elapsed),
      .round_syndrome(round_syn_x),
      .idle(x_idle),
      .cor_push(x_cor_push),
      .cor_beat(x_cor_beat),
      .cor_kind(x_cor_kind),
      .cor_room(x_cor_room),
      .ev_deadline_stop(x_deadline_stop),
      .bp_beats(x_bp_beats),
      .ext_wr_valid(x_ext_wr_valid),
      .ext_wr_sub(ext_wr_sub),
      .ext_wr_index(ext_wr_index),
      .ext_wr_data(ext_wr_data),
      .chk_start(chk_start[LANE_X]),
      .chk_done(chk_done[LANE_X]),
      .chk_violation_valid(chk_violation_valid[LANE_X]),
      .chk_violation_kind(chk_violation_kind[LANE_X*4+:4]),
      .chk_violation_detail(chk_violation_detail[LANE_X*4+:4]),
      .chk_violation_entry(chk_violation_entry[LANE_X*BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W]),
      .ev_bp_fault(x_bp_fault)
  );

  bol_lane #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP(HAS_BP),
      .LANE(LANE_Z)
  ) u_z_lane (
      .clk(clk),
      .rst_n(rst_n),
      .num_qubits(num_qubits),
      .num_gens(z_gens),
      .num_checks(x_gens),
      .tbl_wr_valid(tbl_wr_valid[LANE_Z]),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .tbl_clear(clear_start),
      .tbl_clear_busy(z_clear_busy),
      .frame_clear(frame_clear),
      .round_start(round_take),
      .round_kind(round_kind),
      .round_number(round_number),
      .round_params(round_params),
      .round_elapsed(round_elapsed),
      .round_syndrome(round_syn_z),
      .idle(z_idle),
      .cor_push(z_cor_push),
      .cor_beat(z_cor_beat),
      .cor_kind(z_cor_kind),
      .cor_room(z_cor_room),
      .ev_deadline_stop(z_deadline_stop),
      .bp_beats(z_bp_beats),
      .ext_wr_valid(z_ext_wr_valid),
      .ext_wr_sub(ext_wr_sub),
      .ext_wr_index(ext_wr_index),
      .ext_wr_data(ext_wr_data),
      .chk_start(chk_start[LANE_Z]),
      .chk_done(chk_done[LANE_Z]),
      .chk_violation_valid(chk_violation_valid[LANE_Z]),
      .chk_violation_kind(chk_violation_kind[LANE_Z*4+:4]),
      .chk_violation_detail(chk_violation_detail[LANE_Z*4+:4]),
      .chk_violation_entry(chk_violation_entry[LANE_Z*BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W]),
      .ev_bp_fault(z_bp_fault)
  );

  bol_cor_output #(
      .HAS_READOUT(HAS_READOUT)
  ) u_cor_output (
      .clk(clk),
      .rst_n(rst_n),
      .x_push(x_cor_push),
      .x_beat(x_cor_beat),
      .x_kind(x_cor_kind),
      .x_room(x_cor_room),
      .z_push(z_cor_push),
      .z_beat(z_cor_beat),
      .z_kind(z_cor_kind),
      .z_room(z_cor_room),
      .m_axis_cor_tdata(m_axis_cor_tdata),
      .m_axis_cor_tlast(m_axis_cor_tlast),
      .m_axis_cor_tuser(m_axis_cor_tuser),
      .m_axis_cor_tvalid(m_axis_cor_tvalid),
      .m_axis_cor_tready(m_axis_cor_tready)
  );

endmodule
