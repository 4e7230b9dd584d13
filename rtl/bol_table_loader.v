// Code table loader

module bol_table_loader (
    clk,
    rst_n,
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
    load_mode,
    clear_start,
    clear_busy,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    tables_touched,
    commit_request,
    commit_done,
    commit_violation,
    commit_unwritten,
    violation_valid,
    violation,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    ext_wr_valid,
    ext_wr_lane,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer AXI_ID_W = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

  // Most constants of the shared header belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [BOL_TBL_ADDR_W-1:0] s_axi_awaddr;
  input wire [8-1:0] s_axi_awlen;
  input wire [3-1:0] s_axi_awsize;
  input wire [2-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [64-1:0] s_axi_wdata;
  input wire [8-1:0] s_axi_wstrb;
  // The burst ends on the beat count from awlen, and the bound checker
  // compares that count with wlast.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire load_mode;
  input wire clear_start;
  input wire clear_busy;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_gens;
  input wire [BOL_NG_W-1:0] z_gens;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire tables_touched;
  input wire commit_request;
  output wire commit_done;
  output wire commit_violation;
  output wire commit_unwritten;
  output wire violation_valid;
  output wire [32-1:0] violation;
  output wire [2-1:0] tbl_wr_valid;
  output wire [2-1:0] tbl_wr_table;
  output wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  output wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  output wire ext_wr_valid;
  output wire ext_wr_lane;
  output wire [2-1:0] ext_wr_sub;
  output wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  output wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  output wire [2-1:0] chk_start;
  input wire [2-1:0] chk_done;
  input wire [2-1:0] chk_violation_valid;
  input wire [2*4-1:0] chk_violation_kind;
  input wire [2*4-1:0] chk_violation_detail;
  input wire [2*BOL_VREG_ENTRY_W-1:0] chk_violation_entry;

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;
  localparam integer WORD_W = BOL_TBL_GEN_WORDS_LOG2;

  // Beat from the write channel
  wire commit_idle;
  wire beat_take;
  wire beat_lane;
  wire [1:0] beat_table;
  wire [1:0] beat_sub;
  wire [INDEX_W-1:0] beat_index;
  wire [WORD_W-1:0] beat_word;
  wire [WORD_W-1:0] beat_last_word;

  // Assembled entry
  wire entry_valid;
  wire entry_order;
  wire entry_lane;
  wire [1:0] entry_table;
  wire [1:0] entry_sub;
  wire [INDEX_W-1:0] entry_index;
  wire [BOL_ENTRY_W-1:0] entry_data;

  // Checked entry
  wire checked_valid;
  wire checked_write;
  wire checked_violation;
  wire [3:0] checked_kind;
  wire checked_lane;
  wire [1:0] checked_table;
  wire [1:0] checked_sub;
  wire [INDEX_W-1:0] checked_index;
  wire [BOL_ENTRY_W-1:0] checked_data;
  wire writes_pending;

  bol_table_loader_burst #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .AXI_ID_W(AXI_ID_W),
      .HAS_BP(HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .load_mode(load_mode),
      .clear_start(clear_start),
      .clear_busy(clear_busy),
      .commit_idle(commit_idle),
      .tables_touched(tables_touched),
      .beat_take(beat_take),
      .beat_lane(beat_lane),
      .beat_table(beat_table),
      .beat_sub(beat_sub),
      .beat_index(beat_index),
      .beat_word(beat_word),
      .beat_last_word(beat_last_word)
  );

  bol_table_loader_assemble u_assemble (
      .clk(clk),
      .rst_n(rst_n),
      .clear_start(clear_start),
      .beat_take(beat_take),
      .beat_lane(beat_lane),
      .beat_table(beat_table),
      .beat_sub(beat_sub),
      .beat_index(beat_index),
      .beat_word(beat_word),
      .beat_last_word(beat_last_word),
      .beat_data(s_axi_wdata),
      .entry_valid(entry_valid),
      .entry_order(entry_order),
      .entry_lane(entry_lane),
      .entry_table(entry_table),
      .entry_sub(entry_sub),
      .entry_index(entry_index),
      .entry_data(entry_data)
  );

  bol_table_loader_limits #(
      .MAX_QUBITS(MAX_QUBITS)
  ) u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .clear_start(clear_start),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
      .entry_valid(entry_valid),
      .entry_order(entry_order),
      .entry_lane(entry_lane),
      .entry_table(entry_table),
      .entry_sub(entry_sub),
      .entry_index(entry_index),
      .entry_data(entry_data),
      .checked_valid(checked_valid),
      .checked_write(checked_write),
      .checked_violation(checked_violation),
      .checked_kind(checked_kind),
      .checked_lane(checked_lane),
      .checked_table(checked_table),
      .checked_sub(checked_sub),
      .checked_index(checked_index),
      .checked_data(checked_data)
  );

  bol_table_loader_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .clear_start(clear_start),
      .checked_valid(checked_valid),
      .checked_write(checked_write),
      .checked_lane(checked_lane),
      .checked_table(checked_table),
      .checked_sub(checked_sub),
      .checked_index(checked_index),
      .checked_data(checked_data),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .ext_wr_valid(ext_wr_valid),
      .ext_wr_lane(ext_wr_lane),
      .ext_wr_sub(ext_wr_sub),
      .ext_wr_index(ext_wr_index),
      .ext_wr_data(ext_wr_data),
      .writes_pending(writes_pending)
  );

  bol_table_loader_commit #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .HAS_BP(HAS_BP)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .clear_start(clear_start),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .entry_valid(entry_valid),
      .checked_valid(checked_valid),
      .checked_write(checked_write),
      .checked_violation(checked_violation),
      .checked_kind(checked_kind),
      .checked_lane(checked_lane),
      .checked_table(checked_table),
      .checked_sub(checked_sub),
      .checked_index(checked_index),
      .writes_pending(writes_pending),
      .commit_request(commit_request),
      .commit_idle(commit_idle),
      .commit_done(commit_done),
      .commit_violation(commit_violation),
      .commit_unwritten(commit_unwritten),
      .violation_valid(violation_valid),
      .violation(violation),
      .chk_start(chk_start),
      .chk_done(chk_done),
      .chk_violation_valid(chk_violation_valid),
      .chk_violation_kind(chk_violation_kind),
      .chk_violation_detail(chk_violation_detail),
      .chk_violation_entry(chk_violation_entry)
  );

endmodule
