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
  parameter integer MAX_LOGICALS = 256;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;
  parameter integer AXI_ID_W = 4;

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_X = 0;
  localparam integer LANE_Z = 1;
  localparam integer WALK_ROW_W = BOL_QUBIT_W - BOL_READOUT_BANK_W;
  localparam integer WALK_DATA_W = BOL_READOUT_BANKS * BOL_Q2C_W;
  localparam integer TOG_QUBITS_W = BOL_MAX_WEIGHT * BOL_QUBIT_W;
  localparam integer RO_BEATS_W = 3;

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
  wire [BOL_LOGICALS_W-1:0] num_logicals;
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
  wire window_pending;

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
  wire round_buffer;
  wire soft_valid_x;
  wire soft_valid_z;
  wire soft_buffer;
  wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  wire [BOL_AXIS_W-1:0] soft_data;
  wire [MAX_GENS-1:0] round_syn_x;
  wire [MAX_GENS-1:0] round_syn_z;
  // Data of a final readout, unread without the readout decoder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_QUBITS-1:0] round_data_x;
  wire [MAX_QUBITS-1:0] round_data_z;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ev_round;
  wire ev_overrun;
  wire ev_framing;
  wire ev_no_code;

  // Lanes, as the shared units see them across the border
  wire x_clear_busy;
  wire z_clear_busy;
  wire x_idle_border;
  wire z_idle_border;
  wire x_idle;
  wire z_idle;
  wire x_cor_push;
  wire z_cor_push;
  wire [BOL_AXIS_W-1:0] x_cor_beat;
  wire [BOL_AXIS_W-1:0] z_cor_beat;
  wire [2-1:0] x_cor_kind;
  wire [2-1:0] z_cor_kind;
  wire x_cor_release;
  wire z_cor_release;
  // The lanes count their own room, so the FIFOs' counts go unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_COR_ROOM_W-1:0] x_cor_room;
  wire [BOL_COR_ROOM_W-1:0] z_cor_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire x_deadline_stop;
  wire z_deadline_stop;
  wire x_bp_fault;
  wire z_bp_fault;
  wire x_readout_limit;
  wire z_readout_limit;

  // Lane round inputs, from the ingest or from the readout decoder
  wire lane_start;
  wire [2-1:0] lane_kind;
  wire [BOL_ROUND_W-1:0] lane_number;
  wire [BOL_PARAMS_W-1:0] lane_params;
  wire [BOL_CYCLES_W-1:0] lane_elapsed;
  wire lane_buffer;
  wire [MAX_GENS-1:0] x_lane_syndrome;
  wire [MAX_GENS-1:0] z_lane_syndrome;
  wire lane_window;
  wire lane_frame_clear;

  // Readout decoder
  wire ro_idle;
  wire ro_take;
  wire ro_clear_busy;
  wire ro_lane_start;
  wire [BOL_ROUND_W-1:0] ro_round_number;
  wire [BOL_PARAMS_W-1:0] ro_round_params;
  wire [BOL_CYCLES_W-1:0] ro_round_elapsed;
  wire [MAX_GENS-1:0] x_ro_syndrome;
  wire [MAX_GENS-1:0] z_ro_syndrome;
  wire x_ro_room;
  wire z_ro_room;
  wire ro_frame_clear;
  wire [RO_BEATS_W-1:0] ro_beats;
  wire ro_valid;
  wire [BOL_AXIS_W-1:0] ro_data;
  wire ro_lane;
  wire ev_readout_done;
  wire x_walk_rd_en;
  wire [WALK_ROW_W-1:0] x_walk_rd_row;
  wire z_walk_rd_en;
  wire [WALK_ROW_W-1:0] z_walk_rd_row;
  // Lane state that only the readout decoder reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WALK_DATA_W-1:0] x_walk_rd_data;
  wire [WALK_DATA_W-1:0] z_walk_rd_data;
  wire [MAX_QUBITS-1:0] x_frame_bits;
  wire [MAX_QUBITS-1:0] z_frame_bits;
  wire [MAX_GENS-1:0] x_frame_syndrome_bits;
  wire [MAX_GENS-1:0] z_frame_syndrome_bits;
  wire x_tog_out_valid;
  wire z_tog_out_valid;
  wire [TOG_QUBITS_W-1:0] x_tog_out_qubits;
  wire [TOG_QUBITS_W-1:0] z_tog_out_qubits;
  wire [BOL_MAX_WEIGHT-1:0] x_tog_out_qubit_mask;
  wire [BOL_MAX_WEIGHT-1:0] z_tog_out_qubit_mask;
  wire ro_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg quiet_reg;
  wire quiet_next;

  // Reset
  // The shared units leave reset three cycles after the port's reset ends,
  // one cycle after the lanes, whose reset crosses the border in two
  // registers. By then every flag that the lanes send has crossed the border
  // with its reset value. The fan-out of each block's reset starts at a
  // register of that block.
  reg [2-1:0] reset_hold_reg;
  reg top_rst_n_reg;
  wire top_rst_n = top_rst_n_reg;

  always @(posedge clk) begin
    reset_hold_reg <= {reset_hold_reg[0], rst_n};
    top_rst_n_reg  <= rst_n & reset_hold_reg[0] & reset_hold_reg[1];
  end

  // Gate the port handshakes with both resets
  // The port's reset reaches the shared units a cycle later, so no port may
  // accept a transfer in that cycle either.
  wire ports_live = rst_n & top_rst_n_reg;
  wire host_awready;
  wire host_wready;
  wire host_bvalid;
  wire host_arready;
  wire host_rvalid;
  wire table_awready;
  wire table_wready;
  wire table_bvalid;
  wire syn_tready;
  wire cor_tvalid;

  assign s_axil_awready = host_awready & ports_live;
  assign s_axil_wready = host_wready & ports_live;
  assign s_axil_bvalid = host_bvalid & ports_live;
  assign s_axil_arready = host_arready & ports_live;
  assign s_axil_rvalid = host_rvalid & ports_live;
  assign s_axi_awready = table_awready & ports_live;
  assign s_axi_wready = table_wready & ports_live;
  assign s_axi_bvalid = table_bvalid & ports_live;
  assign s_axis_syn_tready = syn_tready & ports_live;
  assign m_axis_cor_tvalid = cor_tvalid & ports_live;

  // Mask the lanes' flags while a command crosses the border
  // A lane answers a round start, clear or check BOL_BORDER_SETTLE cycles
  // after the shared units issue it, and until then its flags still show
  // the state from before the command.
  localparam integer SETTLE_W = $clog2(BOL_BORDER_SETTLE + 1);
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = BOL_BORDER_SETTLE[SETTLE_W-1:0];
  reg [SETTLE_W-1:0] settle_reg;
  wire border_command = lane_start | lane_frame_clear | clear_start | (|chk_start);

  always @(posedge clk) begin
    if (!top_rst_n) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (border_command) begin
      settle_reg <= SETTLE_CYCLES;
    end else if (settle_reg != {SETTLE_W{1'b0}}) begin
      settle_reg <= settle_reg - 1'b1;
    end
  end

  wire border_settled = settle_reg == {SETTLE_W{1'b0}};
  assign x_idle = x_idle_border & border_settled;
  assign z_idle = z_idle_border & border_settled;

  // Start rounds in lockstep
  // A final readout goes to the readout decoder, which starts the lanes on
  // the residual syndromes once its walk is done.
  assign round_take = round_valid & x_idle & z_idle & ro_idle;
  assign ro_take = round_take & (round_kind == BOL_ROUND_READOUT);

  assign lane_start = ro_lane_start | (round_take & ~ro_take);
  assign lane_kind = ro_lane_start ? BOL_ROUND_READOUT : round_kind;
  assign lane_number = ro_lane_start ? ro_round_number : round_number;
  assign lane_params = ro_lane_start ? ro_round_params : round_params;
  assign lane_elapsed = ro_lane_start ? ro_round_elapsed : round_elapsed;
  assign lane_buffer = ~ro_lane_start & round_buffer;
  assign x_lane_syndrome = ro_lane_start ? x_ro_syndrome : round_syn_x;
  assign z_lane_syndrome = ro_lane_start ? z_ro_syndrome : round_syn_z;

  assign lane_frame_clear = frame_clear | ro_frame_clear;
  assign clear_busy = x_clear_busy | z_clear_busy | ro_clear_busy;

  // Apply the pending window at each frame clear
  // No round starts in the cycle of a clear, and the clear masks the idle
  // flags for the next BOL_BORDER_SETTLE cycles, so the first round after a
  // clear already carries the loaded value. A readout is decoded single shot.
  reg window_reg;

  always @(posedge clk) begin
    if (!top_rst_n) begin
      window_reg <= 1'b0;
    end else if (lane_frame_clear) begin
      window_reg <= window_pending & (HAS_WINDOW != 0);
    end
  end

  assign lane_window = window_reg & (lane_kind == BOL_ROUND_DECODE);

  // Parity beats per lane
  // Only the word bits of the rounded-up operator count matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_LOGICALS_W-1:0] logicals_round_up = num_logicals + 9'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ro_beats = HAS_READOUT != 0 ? logicals_round_up[BOL_LOGICALS_W-1:6] : {RO_BEATS_W{1'b0}};

  // Steer extended table writes to their lane
  assign x_ext_wr_valid = ext_wr_valid & ~ext_wr_lane;
  assign z_ext_wr_valid = ext_wr_valid & ext_wr_lane;

  // Register quiet
  // A first beat accepted in this cycle leaves the ingest non-empty only from
  // the next cycle, so it is masked here. Without it the registered flag
  // would report quiet for one cycle after a frame had begun.
  assign quiet_next = ingest_empty & ~round_valid & x_idle & z_idle & ro_idle &
      ~(s_axis_syn_tvalid & s_axis_syn_tready);

  always @(posedge clk) begin
    if (!top_rst_n) begin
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
      .HAS_READOUT(HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS),
      .HAS_WINDOW(HAS_WINDOW),
      .HAS_SOFT(HAS_SOFT)
  ) u_host_regs (
      .clk(clk),
      .rst_n(top_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(host_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(host_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(host_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(host_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(host_rvalid),
      .s_axil_rready(s_axil_rready),
      .params(params),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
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
      .ev_readout_done(ev_readout_done),
      .ev_readout_limit_x(x_readout_limit),
      .ev_readout_limit_z(z_readout_limit),
      .window_pending(window_pending),
      .window_active(window_reg),
      .irq(irq)
  );

  bol_table_loader #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .AXI_ID_W(AXI_ID_W),
      .HAS_BP(HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_table_loader (
      .clk(clk),
      .rst_n(top_rst_n),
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
      .HAS_READOUT(HAS_READOUT),
      .HAS_SOFT(HAS_SOFT)
  ) u_syn_ingest (
      .clk(clk),
      .rst_n(top_rst_n),
      .s_axis_syn_tdata(s_axis_syn_tdata),
      .s_axis_syn_tlast(s_axis_syn_tlast),
      .s_axis_syn_tuser(s_axis_syn_tuser),
      .s_axis_syn_tvalid(s_axis_syn_tvalid),
      .s_axis_syn_tready(syn_tready),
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
      .round_buffer(round_buffer),
      .round_syn_x(round_syn_x),
      .round_syn_z(round_syn_z),
      .round_data_x(round_data_x),
      .round_data_z(round_data_z),
      .ev_round(ev_round),
      .ev_overrun(ev_overrun),
      .ev_framing(ev_framing),
      .ev_no_code(ev_no_code),
      .soft_valid_x(soft_valid_x),
      .soft_valid_z(soft_valid_z),
      .soft_buffer(soft_buffer),
      .soft_index(soft_index),
      .soft_data(soft_data)
  );

  // X lane and its border
  wire x_lane_rst_n;
  wire [BOL_NQ_W-1:0] x_lane_num_qubits;
  wire [BOL_NG_W-1:0] x_lane_num_gens;
  wire [BOL_NG_W-1:0] x_lane_num_checks;
  wire x_lane_tbl_wr_valid;
  wire [2-1:0] x_lane_tbl_wr_table;
  wire [BOL_QUBIT_W-1:0] x_lane_tbl_wr_index;
  wire [BOL_ENTRY_W-1:0] x_lane_tbl_wr_data;
  wire x_lane_tbl_clear;
  wire x_lane_tbl_clear_busy;
  wire x_lane_frame_clear;
  wire x_lane_round_start;
  wire [2-1:0] x_lane_round_kind;
  wire x_lane_round_window;
  wire [BOL_ROUND_W-1:0] x_lane_round_number;
  wire [BOL_PARAMS_W-1:0] x_lane_round_params;
  wire [BOL_CYCLES_W-1:0] x_lane_round_elapsed;
  wire [MAX_GENS-1:0] x_lane_round_syndrome;
  wire x_lane_round_buffer;
  wire x_lane_soft_valid;
  wire x_lane_soft_buffer;
  wire [BOL_SOFT_INDEX_W-1:0] x_lane_soft_index;
  wire [BOL_AXIS_W-1:0] x_lane_soft_data;
  wire x_lane_idle;
  wire x_lane_cor_push;
  wire [BOL_AXIS_W-1:0] x_lane_cor_beat;
  wire [2-1:0] x_lane_cor_kind;
  wire x_lane_cor_release;
  wire x_lane_ro_room;
  wire x_lane_ev_deadline_stop;
  wire [BOL_BP_BEATS_W-1:0] x_lane_bp_beats;
  wire x_lane_ext_wr_valid;
  wire [2-1:0] x_lane_ext_wr_sub;
  wire [BOL_TBL_EXT_INDEX_W-1:0] x_lane_ext_wr_index;
  wire [BOL_BP_WORD_W-1:0] x_lane_ext_wr_data;
  wire x_lane_chk_start;
  wire x_lane_chk_done;
  wire x_lane_chk_violation_valid;
  wire [4-1:0] x_lane_chk_violation_kind;
  wire [4-1:0] x_lane_chk_violation_detail;
  wire [BOL_VREG_ENTRY_W-1:0] x_lane_chk_violation_entry;
  wire x_lane_ev_bp_fault;
  wire x_lane_walk_rd_en;
  wire [WALK_ROW_W-1:0] x_lane_walk_rd_row;
  wire [WALK_DATA_W-1:0] x_lane_walk_rd_data;
  wire [MAX_QUBITS-1:0] x_lane_frame_bits;
  wire [MAX_GENS-1:0] x_lane_frame_syndrome_bits;
  wire x_lane_tog_out_valid;
  wire [TOG_QUBITS_W-1:0] x_lane_tog_out_qubits;
  wire [BOL_MAX_WEIGHT-1:0] x_lane_tog_out_qubit_mask;
  wire x_lane_ev_readout_limit;

  bol_lane_link #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .HAS_BP     (HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .HAS_WINDOW (HAS_WINDOW),
      .HAS_SOFT   (HAS_SOFT)
  ) u_x_link (
      .clk                      (clk),
      .rst_n                    (top_rst_n),
      .rst_n_in                 (rst_n),
      .num_qubits               (num_qubits),
      .num_gens                 (x_gens),
      .num_checks               (z_gens),
      .tbl_wr_valid             (tbl_wr_valid[LANE_X]),
      .tbl_wr_table             (tbl_wr_table),
      .tbl_wr_index             (tbl_wr_index),
      .tbl_wr_data              (tbl_wr_data),
      .tbl_clear                (clear_start),
      .tbl_clear_busy           (x_clear_busy),
      .frame_clear              (lane_frame_clear),
      .round_start              (lane_start),
      .round_kind               (lane_kind),
      .round_window             (lane_window),
      .round_number             (lane_number),
      .round_params             (lane_params),
      .round_elapsed            (lane_elapsed),
      .round_syndrome           (x_lane_syndrome),
      .round_buffer             (lane_buffer),
      .soft_valid               (soft_valid_x),
      .soft_buffer              (soft_buffer),
      .soft_index               (soft_index),
      .soft_data                (soft_data),
      .idle                     (x_idle_border),
      .cor_push                 (x_cor_push),
      .cor_beat                 (x_cor_beat),
      .cor_kind                 (x_cor_kind),
      .cor_release              (x_cor_release),
      .ro_room                  (x_ro_room),
      .ev_deadline_stop         (x_deadline_stop),
      .bp_beats                 (x_bp_beats),
      .ext_wr_valid             (x_ext_wr_valid),
      .ext_wr_sub               (ext_wr_sub),
      .ext_wr_index             (ext_wr_index),
      .ext_wr_data              (ext_wr_data),
      .chk_start                (chk_start[LANE_X]),
      .chk_done                 (chk_done[LANE_X]),
      .chk_violation_valid      (chk_violation_valid[LANE_X]),
      .chk_violation_kind       (chk_violation_kind[LANE_X*4+:4]),
      .chk_violation_detail     (chk_violation_detail[LANE_X*4+:4]),
      .chk_violation_entry      (chk_violation_entry[LANE_X*BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W]),
      .ev_bp_fault              (x_bp_fault),
      .walk_rd_en               (x_walk_rd_en),
      .walk_rd_row              (x_walk_rd_row),
      .walk_rd_data             (x_walk_rd_data),
      .frame_bits               (x_frame_bits),
      .frame_syndrome_bits      (x_frame_syndrome_bits),
      .tog_out_valid            (x_tog_out_valid),
      .tog_out_qubits           (x_tog_out_qubits),
      .tog_out_qubit_mask       (x_tog_out_qubit_mask),
      .ev_readout_limit         (x_readout_limit),
      .lane_rst_n               (x_lane_rst_n),
      .lane_num_qubits          (x_lane_num_qubits),
      .lane_num_gens            (x_lane_num_gens),
      .lane_num_checks          (x_lane_num_checks),
      .lane_tbl_wr_valid        (x_lane_tbl_wr_valid),
      .lane_tbl_wr_table        (x_lane_tbl_wr_table),
      .lane_tbl_wr_index        (x_lane_tbl_wr_index),
      .lane_tbl_wr_data         (x_lane_tbl_wr_data),
      .lane_tbl_clear           (x_lane_tbl_clear),
      .lane_tbl_clear_busy      (x_lane_tbl_clear_busy),
      .lane_frame_clear         (x_lane_frame_clear),
      .lane_round_start         (x_lane_round_start),
      .lane_round_kind          (x_lane_round_kind),
      .lane_round_window        (x_lane_round_window),
      .lane_round_number        (x_lane_round_number),
      .lane_round_params        (x_lane_round_params),
      .lane_round_elapsed       (x_lane_round_elapsed),
      .lane_round_syndrome      (x_lane_round_syndrome),
      .lane_round_buffer        (x_lane_round_buffer),
      .lane_soft_valid          (x_lane_soft_valid),
      .lane_soft_buffer         (x_lane_soft_buffer),
      .lane_soft_index          (x_lane_soft_index),
      .lane_soft_data           (x_lane_soft_data),
      .lane_idle                (x_lane_idle),
      .lane_cor_push            (x_lane_cor_push),
      .lane_cor_beat            (x_lane_cor_beat),
      .lane_cor_kind            (x_lane_cor_kind),
      .lane_cor_release         (x_lane_cor_release),
      .lane_ro_room             (x_lane_ro_room),
      .lane_ev_deadline_stop    (x_lane_ev_deadline_stop),
      .lane_bp_beats            (x_lane_bp_beats),
      .lane_ext_wr_valid        (x_lane_ext_wr_valid),
      .lane_ext_wr_sub          (x_lane_ext_wr_sub),
      .lane_ext_wr_index        (x_lane_ext_wr_index),
      .lane_ext_wr_data         (x_lane_ext_wr_data),
      .lane_chk_start           (x_lane_chk_start),
      .lane_chk_done            (x_lane_chk_done),
      .lane_chk_violation_valid (x_lane_chk_violation_valid),
      .lane_chk_violation_kind  (x_lane_chk_violation_kind),
      .lane_chk_violation_detail(x_lane_chk_violation_detail),
      .lane_chk_violation_entry (x_lane_chk_violation_entry),
      .lane_ev_bp_fault         (x_lane_ev_bp_fault),
      .lane_walk_rd_en          (x_lane_walk_rd_en),
      .lane_walk_rd_row         (x_lane_walk_rd_row),
      .lane_walk_rd_data        (x_lane_walk_rd_data),
      .lane_frame_bits          (x_lane_frame_bits),
      .lane_frame_syndrome_bits (x_lane_frame_syndrome_bits),
      .lane_tog_out_valid       (x_lane_tog_out_valid),
      .lane_tog_out_qubits      (x_lane_tog_out_qubits),
      .lane_tog_out_qubit_mask  (x_lane_tog_out_qubit_mask),
      .lane_ev_readout_limit    (x_lane_ev_readout_limit)
  );

  bol_lane_border #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP     (HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .HAS_WINDOW (HAS_WINDOW),
      .HAS_SOFT   (HAS_SOFT)
  ) u_x_lane (
      .clk                 (clk),
      .rst_n               (x_lane_rst_n),
      .num_qubits          (x_lane_num_qubits),
      .num_gens            (x_lane_num_gens),
      .num_checks          (x_lane_num_checks),
      .tbl_wr_valid        (x_lane_tbl_wr_valid),
      .tbl_wr_table        (x_lane_tbl_wr_table),
      .tbl_wr_index        (x_lane_tbl_wr_index),
      .tbl_wr_data         (x_lane_tbl_wr_data),
      .tbl_clear           (x_lane_tbl_clear),
      .tbl_clear_busy      (x_lane_tbl_clear_busy),
      .frame_clear         (x_lane_frame_clear),
      .round_start         (x_lane_round_start),
      .round_kind          (x_lane_round_kind),
      .round_window        (x_lane_round_window),
      .round_number        (x_lane_round_number),
      .round_params        (x_lane_round_params),
      .round_elapsed       (x_lane_round_elapsed),
      .round_syndrome      (x_lane_round_syndrome),
      .round_buffer        (x_lane_round_buffer),
      .soft_valid          (x_lane_soft_valid),
      .soft_buffer         (x_lane_soft_buffer),
      .soft_index          (x_lane_soft_index),
      .soft_data           (x_lane_soft_data),
      .idle                (x_lane_idle),
      .cor_push            (x_lane_cor_push),
      .cor_beat            (x_lane_cor_beat),
      .cor_kind            (x_lane_cor_kind),
      .cor_release         (x_lane_cor_release),
      .ro_room             (x_lane_ro_room),
      .ev_deadline_stop    (x_lane_ev_deadline_stop),
      .bp_beats            (x_lane_bp_beats),
      .ext_wr_valid        (x_lane_ext_wr_valid),
      .ext_wr_sub          (x_lane_ext_wr_sub),
      .ext_wr_index        (x_lane_ext_wr_index),
      .ext_wr_data         (x_lane_ext_wr_data),
      .chk_start           (x_lane_chk_start),
      .chk_done            (x_lane_chk_done),
      .chk_violation_valid (x_lane_chk_violation_valid),
      .chk_violation_kind  (x_lane_chk_violation_kind),
      .chk_violation_detail(x_lane_chk_violation_detail),
      .chk_violation_entry (x_lane_chk_violation_entry),
      .ev_bp_fault         (x_lane_ev_bp_fault),
      .walk_rd_en          (x_lane_walk_rd_en),
      .walk_rd_row         (x_lane_walk_rd_row),
      .walk_rd_data        (x_lane_walk_rd_data),
      .frame_bits          (x_lane_frame_bits),
      .frame_syndrome_bits (x_lane_frame_syndrome_bits),
      .tog_out_valid       (x_lane_tog_out_valid),
      .tog_out_qubits      (x_lane_tog_out_qubits),
      .tog_out_qubit_mask  (x_lane_tog_out_qubit_mask),
      .ev_readout_limit    (x_lane_ev_readout_limit)
  );

  // Z lane and its border
  wire z_lane_rst_n;
  wire [BOL_NQ_W-1:0] z_lane_num_qubits;
  wire [BOL_NG_W-1:0] z_lane_num_gens;
  wire [BOL_NG_W-1:0] z_lane_num_checks;
  wire z_lane_tbl_wr_valid;
  wire [2-1:0] z_lane_tbl_wr_table;
  wire [BOL_QUBIT_W-1:0] z_lane_tbl_wr_index;
  wire [BOL_ENTRY_W-1:0] z_lane_tbl_wr_data;
  wire z_lane_tbl_clear;
  wire z_lane_tbl_clear_busy;
  wire z_lane_frame_clear;
  wire z_lane_round_start;
  wire [2-1:0] z_lane_round_kind;
  wire z_lane_round_window;
  wire [BOL_ROUND_W-1:0] z_lane_round_number;
  wire [BOL_PARAMS_W-1:0] z_lane_round_params;
  wire [BOL_CYCLES_W-1:0] z_lane_round_elapsed;
  wire [MAX_GENS-1:0] z_lane_round_syndrome;
  wire z_lane_round_buffer;
  wire z_lane_soft_valid;
  wire z_lane_soft_buffer;
  wire [BOL_SOFT_INDEX_W-1:0] z_lane_soft_index;
  wire [BOL_AXIS_W-1:0] z_lane_soft_data;
  wire z_lane_idle;
  wire z_lane_cor_push;
  wire [BOL_AXIS_W-1:0] z_lane_cor_beat;
  wire [2-1:0] z_lane_cor_kind;
  wire z_lane_cor_release;
  wire z_lane_ro_room;
  wire z_lane_ev_deadline_stop;
  wire [BOL_BP_BEATS_W-1:0] z_lane_bp_beats;
  wire z_lane_ext_wr_valid;
  wire [2-1:0] z_lane_ext_wr_sub;
  wire [BOL_TBL_EXT_INDEX_W-1:0] z_lane_ext_wr_index;
  wire [BOL_BP_WORD_W-1:0] z_lane_ext_wr_data;
  wire z_lane_chk_start;
  wire z_lane_chk_done;
  wire z_lane_chk_violation_valid;
  wire [4-1:0] z_lane_chk_violation_kind;
  wire [4-1:0] z_lane_chk_violation_detail;
  wire [BOL_VREG_ENTRY_W-1:0] z_lane_chk_violation_entry;
  wire z_lane_ev_bp_fault;
  wire z_lane_walk_rd_en;
  wire [WALK_ROW_W-1:0] z_lane_walk_rd_row;
  wire [WALK_DATA_W-1:0] z_lane_walk_rd_data;
  wire [MAX_QUBITS-1:0] z_lane_frame_bits;
  wire [MAX_GENS-1:0] z_lane_frame_syndrome_bits;
  wire z_lane_tog_out_valid;
  wire [TOG_QUBITS_W-1:0] z_lane_tog_out_qubits;
  wire [BOL_MAX_WEIGHT-1:0] z_lane_tog_out_qubit_mask;
  wire z_lane_ev_readout_limit;

  bol_lane_link #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .HAS_BP     (HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .HAS_WINDOW (HAS_WINDOW),
      .HAS_SOFT   (HAS_SOFT)
  ) u_z_link (
      .clk                      (clk),
      .rst_n                    (top_rst_n),
      .rst_n_in                 (rst_n),
      .num_qubits               (num_qubits),
      .num_gens                 (z_gens),
      .num_checks               (x_gens),
      .tbl_wr_valid             (tbl_wr_valid[LANE_Z]),
      .tbl_wr_table             (tbl_wr_table),
      .tbl_wr_index             (tbl_wr_index),
      .tbl_wr_data              (tbl_wr_data),
      .tbl_clear                (clear_start),
      .tbl_clear_busy           (z_clear_busy),
      .frame_clear              (lane_frame_clear),
      .round_start              (lane_start),
      .round_kind               (lane_kind),
      .round_window             (lane_window),
      .round_number             (lane_number),
      .round_params             (lane_params),
      .round_elapsed            (lane_elapsed),
      .round_syndrome           (z_lane_syndrome),
      .round_buffer             (lane_buffer),
      .soft_valid               (soft_valid_z),
      .soft_buffer              (soft_buffer),
      .soft_index               (soft_index),
      .soft_data                (soft_data),
      .idle                     (z_idle_border),
      .cor_push                 (z_cor_push),
      .cor_beat                 (z_cor_beat),
      .cor_kind                 (z_cor_kind),
      .cor_release              (z_cor_release),
      .ro_room                  (z_ro_room),
      .ev_deadline_stop         (z_deadline_stop),
      .bp_beats                 (z_bp_beats),
      .ext_wr_valid             (z_ext_wr_valid),
      .ext_wr_sub               (ext_wr_sub),
      .ext_wr_index             (ext_wr_index),
      .ext_wr_data              (ext_wr_data),
      .chk_start                (chk_start[LANE_Z]),
      .chk_done                 (chk_done[LANE_Z]),
      .chk_violation_valid      (chk_violation_valid[LANE_Z]),
      .chk_violation_kind       (chk_violation_kind[LANE_Z*4+:4]),
      .chk_violation_detail     (chk_violation_detail[LANE_Z*4+:4]),
      .chk_violation_entry      (chk_violation_entry[LANE_Z*BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W]),
      .ev_bp_fault              (z_bp_fault),
      .walk_rd_en               (z_walk_rd_en),
      .walk_rd_row              (z_walk_rd_row),
      .walk_rd_data             (z_walk_rd_data),
      .frame_bits               (z_frame_bits),
      .frame_syndrome_bits      (z_frame_syndrome_bits),
      .tog_out_valid            (z_tog_out_valid),
      .tog_out_qubits           (z_tog_out_qubits),
      .tog_out_qubit_mask       (z_tog_out_qubit_mask),
      .ev_readout_limit         (z_readout_limit),
      .lane_rst_n               (z_lane_rst_n),
      .lane_num_qubits          (z_lane_num_qubits),
      .lane_num_gens            (z_lane_num_gens),
      .lane_num_checks          (z_lane_num_checks),
      .lane_tbl_wr_valid        (z_lane_tbl_wr_valid),
      .lane_tbl_wr_table        (z_lane_tbl_wr_table),
      .lane_tbl_wr_index        (z_lane_tbl_wr_index),
      .lane_tbl_wr_data         (z_lane_tbl_wr_data),
      .lane_tbl_clear           (z_lane_tbl_clear),
      .lane_tbl_clear_busy      (z_lane_tbl_clear_busy),
      .lane_frame_clear         (z_lane_frame_clear),
      .lane_round_start         (z_lane_round_start),
      .lane_round_kind          (z_lane_round_kind),
      .lane_round_window        (z_lane_round_window),
      .lane_round_number        (z_lane_round_number),
      .lane_round_params        (z_lane_round_params),
      .lane_round_elapsed       (z_lane_round_elapsed),
      .lane_round_syndrome      (z_lane_round_syndrome),
      .lane_round_buffer        (z_lane_round_buffer),
      .lane_soft_valid          (z_lane_soft_valid),
      .lane_soft_buffer         (z_lane_soft_buffer),
      .lane_soft_index          (z_lane_soft_index),
      .lane_soft_data           (z_lane_soft_data),
      .lane_idle                (z_lane_idle),
      .lane_cor_push            (z_lane_cor_push),
      .lane_cor_beat            (z_lane_cor_beat),
      .lane_cor_kind            (z_lane_cor_kind),
      .lane_cor_release         (z_lane_cor_release),
      .lane_ro_room             (z_lane_ro_room),
      .lane_ev_deadline_stop    (z_lane_ev_deadline_stop),
      .lane_bp_beats            (z_lane_bp_beats),
      .lane_ext_wr_valid        (z_lane_ext_wr_valid),
      .lane_ext_wr_sub          (z_lane_ext_wr_sub),
      .lane_ext_wr_index        (z_lane_ext_wr_index),
      .lane_ext_wr_data         (z_lane_ext_wr_data),
      .lane_chk_start           (z_lane_chk_start),
      .lane_chk_done            (z_lane_chk_done),
      .lane_chk_violation_valid (z_lane_chk_violation_valid),
      .lane_chk_violation_kind  (z_lane_chk_violation_kind),
      .lane_chk_violation_detail(z_lane_chk_violation_detail),
      .lane_chk_violation_entry (z_lane_chk_violation_entry),
      .lane_ev_bp_fault         (z_lane_ev_bp_fault),
      .lane_walk_rd_en          (z_lane_walk_rd_en),
      .lane_walk_rd_row         (z_lane_walk_rd_row),
      .lane_walk_rd_data        (z_lane_walk_rd_data),
      .lane_frame_bits          (z_lane_frame_bits),
      .lane_frame_syndrome_bits (z_lane_frame_syndrome_bits),
      .lane_tog_out_valid       (z_lane_tog_out_valid),
      .lane_tog_out_qubits      (z_lane_tog_out_qubits),
      .lane_tog_out_qubit_mask  (z_lane_tog_out_qubit_mask),
      .lane_ev_readout_limit    (z_lane_ev_readout_limit)
  );

  bol_lane_border #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP     (HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .HAS_WINDOW (HAS_WINDOW),
      .HAS_SOFT   (HAS_SOFT)
  ) u_z_lane (
      .clk                 (clk),
      .rst_n               (z_lane_rst_n),
      .num_qubits          (z_lane_num_qubits),
      .num_gens            (z_lane_num_gens),
      .num_checks          (z_lane_num_checks),
      .tbl_wr_valid        (z_lane_tbl_wr_valid),
      .tbl_wr_table        (z_lane_tbl_wr_table),
      .tbl_wr_index        (z_lane_tbl_wr_index),
      .tbl_wr_data         (z_lane_tbl_wr_data),
      .tbl_clear           (z_lane_tbl_clear),
      .tbl_clear_busy      (z_lane_tbl_clear_busy),
      .frame_clear         (z_lane_frame_clear),
      .round_start         (z_lane_round_start),
      .round_kind          (z_lane_round_kind),
      .round_window        (z_lane_round_window),
      .round_number        (z_lane_round_number),
      .round_params        (z_lane_round_params),
      .round_elapsed       (z_lane_round_elapsed),
      .round_syndrome      (z_lane_round_syndrome),
      .round_buffer        (z_lane_round_buffer),
      .soft_valid          (z_lane_soft_valid),
      .soft_buffer         (z_lane_soft_buffer),
      .soft_index          (z_lane_soft_index),
      .soft_data           (z_lane_soft_data),
      .idle                (z_lane_idle),
      .cor_push            (z_lane_cor_push),
      .cor_beat            (z_lane_cor_beat),
      .cor_kind            (z_lane_cor_kind),
      .cor_release         (z_lane_cor_release),
      .ro_room             (z_lane_ro_room),
      .ev_deadline_stop    (z_lane_ev_deadline_stop),
      .bp_beats            (z_lane_bp_beats),
      .ext_wr_valid        (z_lane_ext_wr_valid),
      .ext_wr_sub          (z_lane_ext_wr_sub),
      .ext_wr_index        (z_lane_ext_wr_index),
      .ext_wr_data         (z_lane_ext_wr_data),
      .chk_start           (z_lane_chk_start),
      .chk_done            (z_lane_chk_done),
      .chk_violation_valid (z_lane_chk_violation_valid),
      .chk_violation_kind  (z_lane_chk_violation_kind),
      .chk_violation_detail(z_lane_chk_violation_detail),
      .chk_violation_entry (z_lane_chk_violation_entry),
      .ev_bp_fault         (z_lane_ev_bp_fault),
      .walk_rd_en          (z_lane_walk_rd_en),
      .walk_rd_row         (z_lane_walk_rd_row),
      .walk_rd_data        (z_lane_walk_rd_data),
      .frame_bits          (z_lane_frame_bits),
      .frame_syndrome_bits (z_lane_frame_syndrome_bits),
      .tog_out_valid       (z_lane_tog_out_valid),
      .tog_out_qubits      (z_lane_tog_out_qubits),
      .tog_out_qubit_mask  (z_lane_tog_out_qubit_mask),
      .ev_readout_limit    (z_lane_ev_readout_limit)
  );

  // Final readout decoder
  generate
    if (HAS_READOUT != 0) begin : g_readout
      bol_readout #(
          .MAX_QUBITS  (MAX_QUBITS),
          .MAX_GENS    (MAX_GENS),
          .MAX_LOGICALS(MAX_LOGICALS)
      ) u_readout (
          .clk                  (clk),
          .rst_n                (top_rst_n),
          .num_qubits           (num_qubits),
          .num_logicals         (num_logicals),
          .take                 (ro_take),
          .round_number         (round_number),
          .round_params         (round_params),
          .round_elapsed        (round_elapsed),
          .round_data_x         (round_data_x),
          .round_data_z         (round_data_z),
          .x_idle               (x_idle),
          .z_idle               (z_idle),
          .x_walk_rd_en         (x_walk_rd_en),
          .x_walk_rd_row        (x_walk_rd_row),
          .x_walk_rd_data       (x_walk_rd_data),
          .z_walk_rd_en         (z_walk_rd_en),
          .z_walk_rd_row        (z_walk_rd_row),
          .z_walk_rd_data       (z_walk_rd_data),
          .x_frame_bits         (x_frame_bits),
          .x_frame_syndrome_bits(x_frame_syndrome_bits),
          .z_frame_bits         (z_frame_bits),
          .z_frame_syndrome_bits(z_frame_syndrome_bits),
          .x_tog_valid          (x_tog_out_valid),
          .x_tog_qubits         (x_tog_out_qubits),
          .x_tog_qubit_mask     (x_tog_out_qubit_mask),
          .z_tog_valid          (z_tog_out_valid),
          .z_tog_qubits         (z_tog_out_qubits),
          .z_tog_qubit_mask     (z_tog_out_qubit_mask),
          .x_room               (x_ro_room),
          .z_room               (z_ro_room),
          .x_ext_wr_valid       (x_ext_wr_valid),
          .z_ext_wr_valid       (z_ext_wr_valid),
          .ext_wr_sub           (ext_wr_sub),
          .ext_wr_index         (ext_wr_index),
          .ext_wr_data          (ext_wr_data),
          .tbl_clear            (clear_start),
          .clear_busy           (ro_clear_busy),
          .idle                 (ro_idle),
          .lane_start           (ro_lane_start),
          .lane_round_number    (ro_round_number),
          .lane_round_params    (ro_round_params),
          .lane_round_elapsed   (ro_round_elapsed),
          .x_round_syndrome     (x_ro_syndrome),
          .z_round_syndrome     (z_ro_syndrome),
          .frame_clear          (ro_frame_clear),
          .ro_valid             (ro_valid),
          .ro_data              (ro_data),
          .ro_lane              (ro_lane),
          .ro_ready             (ro_ready),
          .ev_readout_done      (ev_readout_done)
      );
    end else begin : g_no_readout
      // The ingest answers every final-readout frame as a framing error
      // here, so no round reaches the readout path.
      assign ro_idle = 1'b1;
      assign ro_clear_busy = 1'b0;
      assign ro_lane_start = 1'b0;
      assign ro_round_number = {BOL_ROUND_W{1'b0}};
      assign ro_round_params = {BOL_PARAMS_W{1'b0}};
      assign ro_round_elapsed = {BOL_CYCLES_W{1'b0}};
      assign x_ro_syndrome = {MAX_GENS{1'b0}};
      assign z_ro_syndrome = {MAX_GENS{1'b0}};
      assign x_ro_room = 1'b1;
      assign z_ro_room = 1'b1;
      assign ro_frame_clear = 1'b0;
      assign ro_valid = 1'b0;
      assign ro_data = {BOL_AXIS_W{1'b0}};
      assign ro_lane = 1'b0;
      assign ev_readout_done = 1'b0;
      assign x_walk_rd_en = 1'b0;
      assign x_walk_rd_row = {WALK_ROW_W{1'b0}};
      assign z_walk_rd_en = 1'b0;
      assign z_walk_rd_row = {WALK_ROW_W{1'b0}};
    end
  endgenerate

  bol_cor_output #(
      .HAS_READOUT(HAS_READOUT)
  ) u_cor_output (
      .clk(clk),
      .rst_n(top_rst_n),
      .x_push(x_cor_push),
      .x_beat(x_cor_beat),
      .x_kind(x_cor_kind),
      .x_room(x_cor_room),
      .x_release(x_cor_release),
      .z_push(z_cor_push),
      .z_beat(z_cor_beat),
      .z_kind(z_cor_kind),
      .z_room(z_cor_room),
      .z_release(z_cor_release),
      .ro_beats(ro_beats),
      .ro_valid(ro_valid),
      .ro_data(ro_data),
      .ro_lane(ro_lane),
      .ro_ready(ro_ready),
      .m_axis_cor_tdata(m_axis_cor_tdata),
      .m_axis_cor_tlast(m_axis_cor_tlast),
      .m_axis_cor_tuser(m_axis_cor_tuser),
      .m_axis_cor_tvalid(cor_tvalid),
      .m_axis_cor_tready(m_axis_cor_tready)
  );

  // Refuse soft reliabilities without BP
  // The missing module stops elaboration in every tool.
  generate
    if ((HAS_SOFT != 0) && (HAS_BP == 0)) begin : g_soft_needs_bp
      bol_config_error_soft_needs_bp u_config_error ();
    end
  endgenerate

endmodule
