// Loader unit test harness

module bol_loader_tb (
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
    chk_violation_entry,
    rd_lane,
    g2q_rd_en,
    g2q_rd_index,
    g2q_rd_data,
    adj_rd_en,
    adj_rd_index,
    adj_rd_data,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    q2c_rd_en,
    q2c_rd_index,
    q2c_rd_data
);

  parameter integer MAX_QUBITS = 64;
  parameter integer MAX_GENS = 32;
  parameter integer NUM_ENGINES = 4;
  parameter integer AXI_ID_W = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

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
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [2-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire load_mode;
  input wire clear_start;
  output wire clear_busy;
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
  input wire rd_lane;
  input wire g2q_rd_en;
  input wire [BOL_GEN_W-1:0] g2q_rd_index;
  output wire [BOL_G2Q_W-1:0] g2q_rd_data;
  input wire [NUM_ENGINES-1:0] adj_rd_en;
  input wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES*BOL_ADJ_W-1:0] adj_rd_data;
  input wire c2g_rd_en;
  input wire [BOL_CHECK_W-1:0] c2g_rd_index;
  output wire [BOL_C2G_W-1:0] c2g_rd_data;
  input wire q2c_rd_en;
  input wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  output wire [BOL_Q2C_W-1:0] q2c_rd_data;

  wire x_clear_busy;
  wire z_clear_busy;
  wire [BOL_G2Q_W-1:0] x_g2q_rd_data;
  wire [BOL_G2Q_W-1:0] z_g2q_rd_data;
  wire [NUM_ENGINES*BOL_ADJ_W-1:0] x_adj_rd_data;
  wire [NUM_ENGINES*BOL_ADJ_W-1:0] z_adj_rd_data;
  wire [BOL_C2G_W-1:0] x_c2g_rd_data;
  wire [BOL_C2G_W-1:0] z_c2g_rd_data;
  wire [BOL_Q2C_W-1:0] x_q2c_rd_data;
  wire [BOL_Q2C_W-1:0] z_q2c_rd_data;
  reg rd_lane_reg;

  assign clear_busy = x_clear_busy || z_clear_busy;

  bol_table_loader #(
      .MAX_QUBITS  (MAX_QUBITS),
      .MAX_GENS    (MAX_GENS),
      .AXI_ID_W    (AXI_ID_W),
      .HAS_BP      (HAS_BP),
      .HAS_READOUT (HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_loader (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .load_mode           (load_mode),
      .clear_start         (clear_start),
      .clear_busy          (clear_busy),
      .num_qubits          (num_qubits),
      .x_gens              (x_gens),
      .z_gens              (z_gens),
      .num_logicals        (num_logicals),
      .tables_touched      (tables_touched),
      .commit_request      (commit_request),
      .commit_done         (commit_done),
      .commit_violation    (commit_violation),
      .commit_unwritten    (commit_unwritten),
      .violation_valid     (violation_valid),
      .violation           (violation),
      .tbl_wr_valid        (tbl_wr_valid),
      .tbl_wr_table        (tbl_wr_table),
      .tbl_wr_index        (tbl_wr_index),
      .tbl_wr_data         (tbl_wr_data),
      .ext_wr_valid        (ext_wr_valid),
      .ext_wr_lane         (ext_wr_lane),
      .ext_wr_sub          (ext_wr_sub),
      .ext_wr_index        (ext_wr_index),
      .ext_wr_data         (ext_wr_data),
      .chk_start           (chk_start),
      .chk_done            (chk_done),
      .chk_violation_valid (chk_violation_valid),
      .chk_violation_kind  (chk_violation_kind),
      .chk_violation_detail(chk_violation_detail),
      .chk_violation_entry (chk_violation_entry)
  );

  // Lane tables
  bol_code_tables #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_x_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_wr_valid[0]),
      .wr_table    (tbl_wr_table),
      .wr_index    (tbl_wr_index),
      .wr_data     (tbl_wr_data),
      .clear       (clear_start),
      .clear_busy  (x_clear_busy),
      .g2q_rd_en   (g2q_rd_en && !rd_lane),
      .g2q_rd_index(g2q_rd_index),
      .g2q_rd_data (x_g2q_rd_data),
      .adj_rd_en   (adj_rd_en & {NUM_ENGINES{!rd_lane}}),
      .adj_rd_index(adj_rd_index),
      .adj_rd_data (x_adj_rd_data),
      .c2g_rd_en   (c2g_rd_en && !rd_lane),
      .c2g_rd_index(c2g_rd_index),
      .c2g_rd_data (x_c2g_rd_data),
      .q2c_rd_en   (q2c_rd_en && !rd_lane),
      .q2c_rd_index(q2c_rd_index),
      .q2c_rd_data (x_q2c_rd_data),
      .walk_rd_en  (1'b0),
      .walk_rd_row ({(BOL_QUBIT_W - BOL_READOUT_BANK_W) {1'b0}}),
      .walk_rd_data()
  );

  bol_code_tables #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_z_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_wr_valid[1]),
      .wr_table    (tbl_wr_table),
      .wr_index    (tbl_wr_index),
      .wr_data     (tbl_wr_data),
      .clear       (clear_start),
      .clear_busy  (z_clear_busy),
      .g2q_rd_en   (g2q_rd_en && rd_lane),
      .g2q_rd_index(g2q_rd_index),
      .g2q_rd_data (z_g2q_rd_data),
      .adj_rd_en   (adj_rd_en & {NUM_ENGINES{rd_lane}}),
      .adj_rd_index(adj_rd_index),
      .adj_rd_data (z_adj_rd_data),
      .c2g_rd_en   (c2g_rd_en && rd_lane),
      .c2g_rd_index(c2g_rd_index),
      .c2g_rd_data (z_c2g_rd_data),
      .q2c_rd_en   (q2c_rd_en && rd_lane),
      .q2c_rd_index(q2c_rd_index),
      .q2c_rd_data (z_q2c_rd_data),
      .walk_rd_en  (1'b0),
      .walk_rd_row ({(BOL_QUBIT_W - BOL_READOUT_BANK_W) {1'b0}}),
      .walk_rd_data()
  );

  // Return the lane that was read
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lane_reg <= 1'b0;
    end else if (g2q_rd_en || (|adj_rd_en) || c2g_rd_en || q2c_rd_en) begin
      rd_lane_reg <= rd_lane;
    end
  end

  assign g2q_rd_data = rd_lane_reg ? z_g2q_rd_data : x_g2q_rd_data;
  assign adj_rd_data = rd_lane_reg ? z_adj_rd_data : x_adj_rd_data;
  assign c2g_rd_data = rd_lane_reg ? z_c2g_rd_data : x_c2g_rd_data;
  assign q2c_rd_data = rd_lane_reg ? z_q2c_rd_data : x_q2c_rd_data;

endmodule
