// Host event counters and interrupt

module bol_host_regs_events (
    clk,
    rst_n,
    counter_clear,
    refuse_event,
    violation_valid,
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
    errors_cleared,
    irq_enable,
    rounds,
    overruns,
    deadline_stops,
    framing_errors,
    no_code_rounds,
    readouts,
    readout_limit_stops,
    errors,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNTER_W = 32;

  input wire clk;
  input wire rst_n;
  input wire counter_clear;
  input wire refuse_event;
  input wire violation_valid;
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
  input wire [BOL_ERR_W-1:0] errors_cleared;
  input wire [BOL_ERR_W-1:0] irq_enable;
  output wire [COUNTER_W-1:0] rounds;
  output wire [COUNTER_W-1:0] overruns;
  output wire [COUNTER_W-1:0] deadline_stops;
  output wire [COUNTER_W-1:0] framing_errors;
  output wire [COUNTER_W-1:0] no_code_rounds;
  output wire [COUNTER_W-1:0] readouts;
  output wire [COUNTER_W-1:0] readout_limit_stops;
  output wire [BOL_ERR_W-1:0] errors;
  output wire irq;

  // Counters
  reg [COUNTER_W-1:0] rounds_reg;
  reg [COUNTER_W-1:0] overruns_reg;
  reg [COUNTER_W-1:0] deadline_stops_reg;
  reg [COUNTER_W-1:0] framing_errors_reg;
  reg [COUNTER_W-1:0] no_code_rounds_reg;
  reg [COUNTER_W-1:0] readouts_reg;
  reg [COUNTER_W-1:0] readout_limit_stops_reg;

  // Errors
  reg [BOL_ERR_W-1:0] errors_reg;
  reg [BOL_ERR_W-1:0] errors_next;
  reg violation_seen_reg;

  wire [BOL_ERR_W-1:0] errors_events;
  wire [1:0] deadline_events;
  wire [1:0] readout_limit_events;

  // Count events
  assign deadline_events = {ev_deadline_x & ev_deadline_z, ev_deadline_x ^ ev_deadline_z};
  assign readout_limit_events = {
    ev_readout_limit_x & ev_readout_limit_z, ev_readout_limit_x ^ ev_readout_limit_z
  };

  always @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      rounds_reg <= {COUNTER_W{1'b0}};
      overruns_reg <= {COUNTER_W{1'b0}};
      deadline_stops_reg <= {COUNTER_W{1'b0}};
      framing_errors_reg <= {COUNTER_W{1'b0}};
      no_code_rounds_reg <= {COUNTER_W{1'b0}};
      readouts_reg <= {COUNTER_W{1'b0}};
      readout_limit_stops_reg <= {COUNTER_W{1'b0}};
    end else begin
      rounds_reg <= rounds_reg + {{(COUNTER_W - 1) {1'b0}}, ev_round};
      overruns_reg <= overruns_reg + {{(COUNTER_W - 1) {1'b0}}, ev_overrun};
      deadline_stops_reg <= deadline_stops_reg + {{(COUNTER_W - 2) {1'b0}}, deadline_events};
      framing_errors_reg <= framing_errors_reg + {{(COUNTER_W - 1) {1'b0}}, ev_framing};
      no_code_rounds_reg <= no_code_rounds_reg + {{(COUNTER_W - 1) {1'b0}}, ev_no_code};
      readouts_reg <= readouts_reg + {{(COUNTER_W - 1) {1'b0}}, ev_readout_done};
      readout_limit_stops_reg <= readout_limit_stops_reg +
          {{(COUNTER_W - 2) {1'b0}}, readout_limit_events};
    end
  end

  // Sticky errors
  assign errors_events = {
    ev_readout_limit_x | ev_readout_limit_z,
    ev_readout_done,
    ev_bp_fault,
    ev_no_code,
    ev_deadline_x | ev_deadline_z,
    refuse_event,
    violation_valid & ~violation_seen_reg,
    ev_framing,
    ev_overrun
  };

  always @* begin
    errors_next = (errors_reg & ~errors_cleared) | errors_events;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      errors_reg <= {BOL_ERR_W{1'b0}};
      violation_seen_reg <= 1'b0;
    end else begin
      errors_reg <= errors_next;
      violation_seen_reg <= violation_valid;
    end
  end

  assign rounds = rounds_reg;
  assign overruns = overruns_reg;
  assign deadline_stops = deadline_stops_reg;
  assign framing_errors = framing_errors_reg;
  assign no_code_rounds = no_code_rounds_reg;
  assign readouts = readouts_reg;
  assign readout_limit_stops = readout_limit_stops_reg;
  assign errors = errors_reg;
  assign irq = |(errors_reg & irq_enable);

endmodule
