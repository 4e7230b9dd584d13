// Host register file

module bol_host_regs (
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
    params,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    x_bp_beats,
    z_bp_beats,
    ingest_hold,
    quiet,
    clear_start,
    clear_busy,
    load_mode,
    tables_touched,
    commit_request,
    commit_done,
    commit_violation,
    commit_unwritten,
    violation_valid,
    violation,
    code_valid,
    frame_clear,
    ev_round,
    ev_overrun,
    ev_framing,
    ev_no_code,
    ev_deadline_x,
    ev_deadline_z,
    ev_bp_fault,
    ev_readout_done,
    ev_readout_limit_x,
    ev_readout_limit_z,
    window_pending,
    window_active,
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

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  output wire [BOL_PARAMS_W-1:0] params;
  output wire [BOL_NQ_W-1:0] num_qubits;
  output wire [BOL_NG_W-1:0] x_gens;
  output wire [BOL_NG_W-1:0] z_gens;
  output wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire [BOL_BP_BEATS_W-1:0] x_bp_beats;
  output wire [BOL_BP_BEATS_W-1:0] z_bp_beats;
  output wire ingest_hold;
  input wire quiet;
  output wire clear_start;
  input wire clear_busy;
  output wire load_mode;
  input wire tables_touched;
  output wire commit_request;
  input wire commit_done;
  input wire commit_violation;
  input wire commit_unwritten;
  input wire violation_valid;
  input wire [32-1:0] violation;
  output wire code_valid;
  output wire frame_clear;
  input wire ev_round;
  input wire ev_overrun;
  input wire ev_framing;
  input wire ev_no_code;
  input wire ev_deadline_x;
  input wire ev_deadline_z;
  input wire ev_bp_fault;
  input wire ev_readout_done;
  input wire ev_readout_limit_x;
  input wire ev_readout_limit_z;
  output wire window_pending;
  input wire window_active;
  output wire irq;

  localparam integer COUNTER_W = 32;
  localparam integer STATUS_W = 10;

  // Register write from the bus
  wire write_fire;
  wire [BOL_REG_ADDR_W-1:0] write_addr;
  wire [32-1:0] write_data;
  wire [4-1:0] write_strb;
  wire [32-1:0] read_data;
  wire [1:0] read_resp;

  // Control and status
  wire geometry_writable;
  wire window_value_ok;
  wire soft_value_ok;
  wire counter_clear;
  wire refuse_event;
  wire [STATUS_W-1:0] status_value;

  // Counters and errors
  wire [COUNTER_W-1:0] rounds;
  wire [COUNTER_W-1:0] overruns;
  wire [COUNTER_W-1:0] deadline_stops;
  wire [COUNTER_W-1:0] framing_errors;
  wire [COUNTER_W-1:0] no_code_rounds;
  wire [COUNTER_W-1:0] readouts;
  wire [COUNTER_W-1:0] readout_limit_stops;
  wire [BOL_ERR_W-1:0] errors;
  wire [BOL_ERR_W-1:0] errors_cleared;
  wire [BOL_ERR_W-1:0] irq_enable;

  bol_host_regs_access u_access (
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .geometry_writable(geometry_writable),
      .window_value_ok(window_value_ok),
      .soft_value_ok(soft_value_ok),
      .read_data(read_data),
      .read_resp(read_resp),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb)
  );

  bol_host_regs_file #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP(HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS),
      .HAS_WINDOW(HAS_WINDOW),
      .HAS_SOFT(HAS_SOFT)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb),
      .geometry_writable(geometry_writable),
      .s_axil_araddr(s_axil_araddr),
      .read_data(read_data),
      .read_resp(read_resp),
      .status_value(status_value),
      .violation(violation),
      .rounds(rounds),
      .overruns(overruns),
      .deadline_stops(deadline_stops),
      .framing_errors(framing_errors),
      .no_code_rounds(no_code_rounds),
      .readouts(readouts),
      .readout_limit_stops(readout_limit_stops),
      .errors(errors),
      .errors_cleared(errors_cleared),
      .irq_enable(irq_enable),
      .params(params),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
      .x_bp_beats(x_bp_beats),
      .z_bp_beats(z_bp_beats),
      .window_value_ok(window_value_ok),
      .window_pending(window_pending),
      .window_active(window_active),
      .soft_value_ok(soft_value_ok)
  );

  bol_host_regs_control #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS(MAX_GENS),
      .HAS_BP(HAS_BP),
      .HAS_READOUT(HAS_READOUT),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .command_data(write_data[3:0]),
      .command_strb(write_strb[0]),
      .num_qubits(num_qubits),
      .x_gens(x_gens),
      .z_gens(z_gens),
      .num_logicals(num_logicals),
      .x_bp_beats(x_bp_beats),
      .z_bp_beats(z_bp_beats),
      .quiet(quiet),
      .clear_busy(clear_busy),
      .tables_touched(tables_touched),
      .commit_done(commit_done),
      .commit_violation(commit_violation),
      .commit_unwritten(commit_unwritten),
      .violation_valid(violation_valid),
      .geometry_writable(geometry_writable),
      .counter_clear(counter_clear),
      .refuse_event(refuse_event),
      .status_value(status_value),
      .load_mode(load_mode),
      .ingest_hold(ingest_hold),
      .code_valid(code_valid),
      .clear_start(clear_start),
      .frame_clear(frame_clear),
      .commit_request(commit_request)
  );

  bol_host_regs_events u_events (
      .clk(clk),
      .rst_n(rst_n),
      .counter_clear(counter_clear),
      .refuse_event(refuse_event),
      .violation_valid(violation_valid),
      .ev_round(ev_round),
      .ev_overrun(ev_overrun),
      .ev_framing(ev_framing),
      .ev_no_code(ev_no_code),
      .ev_deadline_x(ev_deadline_x),
      .ev_deadline_z(ev_deadline_z),
      .ev_bp_fault(ev_bp_fault),
      .ev_readout_done(ev_readout_done),
      .ev_readout_limit_x(ev_readout_limit_x),
      .ev_readout_limit_z(ev_readout_limit_z),
      .errors_cleared(errors_cleared),
      .irq_enable(irq_enable),
      .rounds(rounds),
      .overruns(overruns),
      .deadline_stops(deadline_stops),
      .framing_errors(framing_errors),
      .no_code_rounds(no_code_rounds),
      .readouts(readouts),
      .readout_limit_stops(readout_limit_stops),
      .errors(errors),
      .irq(irq)
  );

endmodule
