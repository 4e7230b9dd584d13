// Host load sequence and frame clear

module bol_host_regs_control (
    clk,
    rst_n,
    write_fire,
    write_addr,
    command_data,
    command_strb,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    x_bp_beats,
    z_bp_beats,
    quiet,
    clear_busy,
    tables_touched,
    commit_done,
    commit_violation,
    commit_unwritten,
    violation_valid,
    geometry_writable,
    counter_clear,
    refuse_event,
    status_value,
    load_mode,
    ingest_hold,
    code_valid,
    clear_start,
    frame_clear,
    commit_request
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = 32;
  localparam integer STATUS_W = 10;

  input wire clk;
  input wire rst_n;
  input wire write_fire;
  input wire [BOL_REG_ADDR_W-1:0] write_addr;
  input wire [4-1:0] command_data;
  input wire command_strb;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_gens;
  input wire [BOL_NG_W-1:0] z_gens;
  input wire [BOL_LOGICALS_W-1:0] num_logicals;
  input wire [BOL_BP_BEATS_W-1:0] x_bp_beats;
  input wire [BOL_BP_BEATS_W-1:0] z_bp_beats;
  input wire quiet;
  input wire clear_busy;
  input wire tables_touched;
  input wire commit_done;
  input wire commit_violation;
  input wire commit_unwritten;
  input wire violation_valid;
  output wire geometry_writable;
  output wire counter_clear;
  output reg refuse_event;
  output reg [STATUS_W-1:0] status_value;
  output wire load_mode;
  output wire ingest_hold;
  output wire code_valid;
  output wire clear_start;
  output wire frame_clear;
  output wire commit_request;

  // Control states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD_PENDING = 3'd1;
  localparam [2:0] STATE_CLEARING = 3'd2;
  localparam [2:0] STATE_LOAD_MODE = 3'd3;
  localparam [2:0] STATE_COMMITTING = 3'd4;
  localparam [2:0] STATE_FRAME_PENDING = 3'd5;

  localparam [BOL_BP_BEATS_W-1:0] BEATS_LIMIT = BOL_BP_MAX_BEATS[BOL_BP_BEATS_W-1:0];

  // Load and frame clear control
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg code_valid_reg;
  reg code_valid_next;
  reg refused_reg;
  reg refused_next;
  reg unwritten_reg;
  reg unwritten_next;
  reg bad_geometry_reg;
  reg bad_geometry_next;
  reg clear_start_reg;
  reg clear_start_next;
  reg frame_clear_reg;
  reg frame_clear_next;
  reg commit_request_reg;
  reg commit_request_next;
  reg clear_seen_reg;
  reg clear_seen_next;
  reg reload_reg;
  reg reload_next;

  wire control_write;
  wire [3:0] command;
  wire do_load_request;
  wire do_load_commit;
  wire do_frame_clear;
  wire geometry_bad;

  // Decode commands
  assign control_write = write_fire & (write_addr == BOL_REG_CONTROL);
  assign command = command_data & {4{control_write & command_strb}};
  assign do_load_request = command[BOL_CTL_LOAD_REQUEST];
  assign do_load_commit = command[BOL_CTL_LOAD_COMMIT] & ~command[BOL_CTL_LOAD_REQUEST];
  assign do_frame_clear = command[BOL_CTL_FRAME_CLEAR] & ~command[BOL_CTL_LOAD_COMMIT] &
      ~command[BOL_CTL_LOAD_REQUEST];
  assign counter_clear = command[BOL_CTL_COUNTER_CLEAR];

  // Check geometry limits
  assign geometry_bad = (num_qubits == {BOL_NQ_W{1'b0}}) |
      ({{(DATA_W - BOL_NQ_W) {1'b0}}, num_qubits} > MAX_QUBITS) |
      (x_gens == {BOL_NG_W{1'b0}}) |
      ({{(DATA_W - BOL_NG_W) {1'b0}}, x_gens} > MAX_GENS) |
      (z_gens == {BOL_NG_W{1'b0}}) |
      ({{(DATA_W - BOL_NG_W) {1'b0}}, z_gens} > MAX_GENS) |
      ((HAS_BP != 0) & ((x_bp_beats > BEATS_LIMIT) | (z_bp_beats > BEATS_LIMIT))) |
      ((HAS_READOUT != 0) & ({{(DATA_W - BOL_LOGICALS_W) {1'b0}}, num_logicals} > MAX_LOGICALS));

  assign geometry_writable = (state_reg == STATE_LOAD_MODE) & ~tables_touched;

  // Load sequence and frame clear
  always @* begin
    state_next = state_reg;
    code_valid_next = code_valid_reg;
    refused_next = refused_reg;
    unwritten_next = unwritten_reg;
    bad_geometry_next = bad_geometry_reg;
    clear_start_next = 1'b0;
    frame_clear_next = 1'b0;
    commit_request_next = 1'b0;
    clear_seen_next = clear_seen_reg;
    reload_next = 1'b0;
    refuse_event = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (do_load_request) begin
          state_next = STATE_LOAD_PENDING;
          refused_next = 1'b0;
          unwritten_next = 1'b0;
          bad_geometry_next = 1'b0;
        end else if (do_frame_clear) begin
          state_next = STATE_FRAME_PENDING;
        end
      end

      STATE_LOAD_PENDING: begin
        if (quiet) begin
          state_next = STATE_CLEARING;
          code_valid_next = 1'b0;
          clear_start_next = 1'b1;
          frame_clear_next = 1'b1;
          clear_seen_next = 1'b0;
        end
      end

      // Leave only after the tables have raised and dropped clear_busy
      STATE_CLEARING: begin
        if (clear_busy) begin
          clear_seen_next = 1'b1;
        end
        if (clear_seen_reg & ~clear_busy) begin
          state_next = STATE_LOAD_MODE;
        end
      end

      STATE_LOAD_MODE: begin
        if (do_load_request) begin
          state_next = STATE_LOAD_PENDING;
          refused_next = 1'b0;
          unwritten_next = 1'b0;
          bad_geometry_next = 1'b0;
        end else if (do_load_commit) begin
          if (geometry_bad) begin
            refused_next = 1'b1;
            unwritten_next = 1'b0;
            bad_geometry_next = 1'b1;
            refuse_event = 1'b1;
          end else begin
            state_next = STATE_COMMITTING;
            commit_request_next = 1'b1;
          end
        end
      end

      // Hold a load request until the verdict, so the loader never sees a
      // clear in the middle of its scan.
      STATE_COMMITTING: begin
        reload_next = reload_reg | do_load_request;
        if (commit_done) begin
          reload_next = 1'b0;
          if (commit_violation | commit_unwritten) begin
            state_next = STATE_LOAD_MODE;
            refused_next = 1'b1;
            unwritten_next = commit_unwritten;
            bad_geometry_next = 1'b0;
            refuse_event = 1'b1;
          end else begin
            state_next = STATE_IDLE;
            code_valid_next = 1'b1;
            refused_next = 1'b0;
            unwritten_next = 1'b0;
            bad_geometry_next = 1'b0;
          end
          if (reload_reg | do_load_request) begin
            state_next = STATE_LOAD_PENDING;
            refused_next = 1'b0;
            unwritten_next = 1'b0;
            bad_geometry_next = 1'b0;
          end
        end
      end

      STATE_FRAME_PENDING: begin
        if (do_load_request) begin
          state_next = STATE_LOAD_PENDING;
          refused_next = 1'b0;
          unwritten_next = 1'b0;
          bad_geometry_next = 1'b0;
        end else if (quiet) begin
          state_next = STATE_IDLE;
          frame_clear_next = 1'b1;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      code_valid_reg <= 1'b0;
      refused_reg <= 1'b0;
      unwritten_reg <= 1'b0;
      bad_geometry_reg <= 1'b0;
      clear_start_reg <= 1'b0;
      frame_clear_reg <= 1'b0;
      commit_request_reg <= 1'b0;
      clear_seen_reg <= 1'b0;
      reload_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      code_valid_reg <= code_valid_next;
      refused_reg <= refused_next;
      unwritten_reg <= unwritten_next;
      bad_geometry_reg <= bad_geometry_next;
      clear_start_reg <= clear_start_next;
      frame_clear_reg <= frame_clear_next;
      commit_request_reg <= commit_request_next;
      clear_seen_reg <= clear_seen_next;
      reload_reg <= reload_next;
    end
  end

  // Status word
  always @* begin
    status_value = {STATUS_W{1'b0}};
    status_value[BOL_STS_LOAD_PENDING] = state_reg == STATE_LOAD_PENDING;
    status_value[BOL_STS_CLEAR_BUSY] = state_reg == STATE_CLEARING;
    status_value[BOL_STS_LOAD_MODE] = load_mode;
    status_value[BOL_STS_CODE_VALID] = code_valid_reg;
    status_value[BOL_STS_FRAME_CLEAR_BUSY] = state_reg == STATE_FRAME_PENDING;
    status_value[BOL_STS_COMMIT_REFUSED] = refused_reg;
    status_value[BOL_STS_IDLE] = quiet;
    status_value[BOL_STS_UNWRITTEN] = unwritten_reg;
    status_value[BOL_STS_BAD_GEOMETRY] = bad_geometry_reg;
    status_value[BOL_STS_VIOLATION] = violation_valid;
  end


  assign load_mode = (state_reg == STATE_LOAD_MODE) | (state_reg == STATE_COMMITTING);
  assign ingest_hold = state_reg != STATE_IDLE;
  assign code_valid = code_valid_reg;
  assign clear_start = clear_start_reg;
  assign frame_clear = frame_clear_reg;
  assign commit_request = commit_request_reg;

endmodule
