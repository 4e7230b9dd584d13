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
    irq
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;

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
  output wire irq;

  // Control states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD_PENDING = 3'd1;
  localparam [2:0] STATE_CLEARING = 3'd2;
  localparam [2:0] STATE_LOAD_MODE = 3'd3;
  localparam [2:0] STATE_COMMITTING = 3'd4;
  localparam [2:0] STATE_FRAME_PENDING = 3'd5;

  // Bus responses
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Register widths
  localparam integer DATA_W = 32;
  localparam integer WRITE_W = 32;
  localparam integer STRB_W = 4;
  localparam integer COUNTER_W = 32;
  localparam integer FLIP_CAP_W = BOL_FLIPS_W;
  localparam integer DEADLINE_W = BOL_CYCLES_W;
  localparam integer RESERVE_W = 16;
  localparam integer READOUT_LIMIT_W = 16;
  localparam integer STATUS_W = 10;
  localparam integer Z_BEATS_LSB = 16;
  localparam [BOL_BP_BEATS_W-1:0] BEATS_LIMIT = BOL_BP_MAX_BEATS[BOL_BP_BEATS_W-1:0];

  // Build constants
  localparam integer FEATURES_LOGICALS_LSB = 16;
  localparam [DATA_W-1:0] FEATURES_VALUE =
      ((HAS_READOUT != 0) ? MAX_LOGICALS * (2 ** FEATURES_LOGICALS_LSB) : 0) +
      BOL_DEADLINE_GUARD * 256 + NUM_ENGINES * 16 + ((HAS_READOUT != 0) ? 2 : 0) +
      ((HAS_BP != 0) ? 1 : 0);
  localparam [DATA_W-1:0] SIZE_VALUE = MAX_GENS * 65536 + MAX_QUBITS;

  // Write channel
  reg aw_have_reg;
  reg aw_have_next;
  reg awready_reg;
  reg [BOL_REG_ADDR_W-1:0] aw_addr_reg;
  reg w_have_reg;
  reg w_have_next;
  reg wready_reg;
  reg [WRITE_W-1:0] w_data_reg;
  reg [STRB_W-1:0] w_strb_reg;
  reg bvalid_reg;
  reg bvalid_next;
  reg [1:0] bresp_reg;
  reg [1:0] bresp_next;

  // Read channel
  reg arready_reg;
  reg rvalid_reg;
  reg rvalid_next;
  reg [DATA_W-1:0] rdata_reg;
  reg [1:0] rresp_reg;
  reg [DATA_W-1:0] read_data;
  reg [1:0] read_resp;

  // Per-round parameters
  reg [FLIP_CAP_W-1:0] flip_cap_reg;
  reg [FLIP_CAP_W-1:0] flip_cap_next;
  reg [DEADLINE_W-1:0] deadline_reg;
  reg [DEADLINE_W-1:0] deadline_next;
  reg [BOL_BP_ITERS_W-1:0] bp_iters_reg;
  reg [BOL_BP_ITERS_W-1:0] bp_iters_next;
  reg [BOL_BP_SCALE_W-1:0] bp_scale_reg;
  reg [BOL_BP_SCALE_W-1:0] bp_scale_next;
  reg [BOL_BP_PRIOR_W-1:0] bp_prior_reg;
  reg [BOL_BP_PRIOR_W-1:0] bp_prior_next;
  reg [RESERVE_W-1:0] bp_reserve_reg;
  reg [RESERVE_W-1:0] bp_reserve_next;
  reg [READOUT_LIMIT_W-1:0] readout_limit_reg;
  reg [READOUT_LIMIT_W-1:0] readout_limit_next;

  // Geometry
  reg [BOL_NQ_W-1:0] num_qubits_reg;
  reg [BOL_NQ_W-1:0] num_qubits_next;
  reg [BOL_NG_W-1:0] x_gens_reg;
  reg [BOL_NG_W-1:0] x_gens_next;
  reg [BOL_NG_W-1:0] z_gens_reg;
  reg [BOL_NG_W-1:0] z_gens_next;
  reg [BOL_LOGICALS_W-1:0] num_logicals_reg;
  reg [BOL_LOGICALS_W-1:0] num_logicals_next;
  reg [BOL_BP_BEATS_W-1:0] x_bp_beats_reg;
  reg [BOL_BP_BEATS_W-1:0] x_bp_beats_next;
  reg [BOL_BP_BEATS_W-1:0] z_bp_beats_reg;
  reg [BOL_BP_BEATS_W-1:0] z_bp_beats_next;

  // Counters
  reg [COUNTER_W-1:0] rounds_reg;
  reg [COUNTER_W-1:0] overruns_reg;
  reg [COUNTER_W-1:0] deadline_stops_reg;
  reg [COUNTER_W-1:0] framing_errors_reg;
  reg [COUNTER_W-1:0] no_code_rounds_reg;
  reg [COUNTER_W-1:0] readouts_reg;
  reg [COUNTER_W-1:0] readout_limit_stops_reg;

  // Errors and interrupt
  reg [BOL_ERR_W-1:0] errors_reg;
  reg [BOL_ERR_W-1:0] errors_next;
  reg [BOL_ERR_W-1:0] irq_enable_reg;
  reg [BOL_ERR_W-1:0] irq_enable_next;
  reg violation_seen_reg;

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
  reg refuse_event;

  wire aw_fire;
  wire w_fire;
  wire ar_fire;
  wire write_fire;
  wire [WRITE_W-1:0] merge_mask;
  // No writable field reaches the top byte.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_W-1:0] data_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire geometry_writable;
  wire control_write;
  wire [3:0] command;
  wire do_load_request;
  wire do_load_commit;
  wire do_frame_clear;
  wire do_counter_clear;
  wire geometry_bad;
  wire [BOL_BP_ITERS_W-1:0] bp_iters_written;
  wire [BOL_ERR_W-1:0] errors_events;
  wire [BOL_ERR_W-1:0] errors_cleared;
  wire [1:0] deadline_events;
  wire [1:0] readout_limit_events;
  reg [STATUS_W-1:0] status_value;

  // Channel handshakes
  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign w_fire = s_axil_wvalid & s_axil_wready;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign write_fire = aw_have_reg & w_have_reg & ~bvalid_reg;

  // Byte strobes
  assign merge_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  assign data_bits = w_data_reg & merge_mask;

  // Decode commands
  assign control_write = write_fire & (aw_addr_reg == BOL_REG_CONTROL);
  assign command = w_data_reg[3:0] & {4{control_write & w_strb_reg[0]}};
  assign do_load_request = command[BOL_CTL_LOAD_REQUEST];
  assign do_load_commit = command[BOL_CTL_LOAD_COMMIT] & ~command[BOL_CTL_LOAD_REQUEST];
  assign do_frame_clear = command[BOL_CTL_FRAME_CLEAR] & ~command[BOL_CTL_LOAD_COMMIT] &
      ~command[BOL_CTL_LOAD_REQUEST];
  assign do_counter_clear = command[BOL_CTL_COUNTER_CLEAR];

  // Check geometry limits
  assign geometry_bad = (num_qubits_reg == {BOL_NQ_W{1'b0}}) |
      ({{(DATA_W - BOL_NQ_W) {1'b0}}, num_qubits_reg} > MAX_QUBITS) |
      (x_gens_reg == {BOL_NG_W{1'b0}}) |
      ({{(DATA_W - BOL_NG_W) {1'b0}}, x_gens_reg} > MAX_GENS) |
      (z_gens_reg == {BOL_NG_W{1'b0}}) |
      ({{(DATA_W - BOL_NG_W) {1'b0}}, z_gens_reg} > MAX_GENS) |
      ((HAS_BP != 0) & ((x_bp_beats_reg > BEATS_LIMIT) | (z_bp_beats_reg > BEATS_LIMIT))) |
      ((HAS_READOUT != 0) & ({{(DATA_W - BOL_LOGICALS_W) {1'b0}}, num_logicals_reg} > MAX_LOGICALS));

  assign geometry_writable = (state_reg == STATE_LOAD_MODE) & ~tables_touched;

  // Accept address and data in either order
  always @* begin
    aw_have_next = aw_have_reg;
    w_have_next  = w_have_reg;
    bvalid_next  = bvalid_reg;
    bresp_next   = bresp_reg;

    if (aw_fire) begin
      aw_have_next = 1'b1;
    end
    if (w_fire) begin
      w_have_next = 1'b1;
    end

    if (bvalid_reg & s_axil_bready) begin
      bvalid_next = 1'b0;
    end

    if (write_fire) begin
      aw_have_next = 1'b0;
      w_have_next  = 1'b0;
      bvalid_next  = 1'b1;
      bresp_next   = RESP_OKAY;
      case (aw_addr_reg)
        BOL_REG_ID, BOL_REG_FEATURES, BOL_REG_SIZE, BOL_REG_CONTROL, BOL_REG_STATUS,
        BOL_REG_VIOLATION, BOL_REG_FLIP_CAP, BOL_REG_DEADLINE, BOL_REG_BP_ITERS,
        BOL_REG_BP_SCALE, BOL_REG_BP_PRIOR, BOL_REG_BP_RESERVE, BOL_REG_READOUT_LIMIT,
        BOL_REG_ROUNDS, BOL_REG_OVERRUNS, BOL_REG_DEADLINE_STOPS, BOL_REG_FRAMING_ERRORS,
        BOL_REG_NO_CODE_ROUNDS, BOL_REG_READOUTS, BOL_REG_READOUT_LIMIT_STOPS, BOL_REG_ERRORS,
        BOL_REG_IRQ_ENABLE: begin
          bresp_next = RESP_OKAY;
        end
        BOL_REG_NUM_LOGICALS, BOL_REG_NUM_QUBITS, BOL_REG_X_GENS, BOL_REG_Z_GENS,
        BOL_REG_BP_BEATS: begin
          bresp_next = geometry_writable ? RESP_OKAY : RESP_SLVERR;
        end
        default: begin
          bresp_next = RESP_SLVERR;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_have_reg <= 1'b0;
      w_have_reg  <= 1'b0;
      awready_reg <= 1'b1;
      wready_reg  <= 1'b1;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      aw_have_reg <= aw_have_next;
      w_have_reg  <= w_have_next;
      awready_reg <= ~aw_have_next;
      wready_reg  <= ~w_have_next;
      bvalid_reg  <= bvalid_next;
      bresp_reg   <= bresp_next;
    end
  end

  // Capture write payload
  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata[WRITE_W-1:0];
      w_strb_reg <= s_axil_wstrb[STRB_W-1:0];
    end
  end

  // Merge written bytes
  assign bp_iters_written = (bp_iters_reg & ~merge_mask[BOL_BP_ITERS_W-1:0]) |
      data_bits[BOL_BP_ITERS_W-1:0];

  always @* begin
    flip_cap_next = flip_cap_reg;
    deadline_next = deadline_reg;
    bp_iters_next = bp_iters_reg;
    bp_scale_next = bp_scale_reg;
    bp_prior_next = bp_prior_reg;
    bp_reserve_next = bp_reserve_reg;
    readout_limit_next = readout_limit_reg;
    num_qubits_next = num_qubits_reg;
    x_gens_next = x_gens_reg;
    z_gens_next = z_gens_reg;
    num_logicals_next = num_logicals_reg;
    x_bp_beats_next = x_bp_beats_reg;
    z_bp_beats_next = z_bp_beats_reg;
    irq_enable_next = irq_enable_reg;

    if (write_fire) begin
      case (aw_addr_reg)
        BOL_REG_FLIP_CAP: begin
          flip_cap_next = (flip_cap_reg & ~merge_mask[FLIP_CAP_W-1:0]) | data_bits[FLIP_CAP_W-1:0];
        end
        BOL_REG_DEADLINE: begin
          deadline_next = (deadline_reg & ~merge_mask[DEADLINE_W-1:0]) | data_bits[DEADLINE_W-1:0];
        end
        BOL_REG_BP_ITERS: begin
          bp_iters_next = (bp_iters_written > BOL_BP_ITERS_LIMIT) ? BOL_BP_ITERS_LIMIT :
              bp_iters_written;
        end
        BOL_REG_BP_SCALE: begin
          bp_scale_next = (bp_scale_reg & ~merge_mask[BOL_BP_SCALE_W-1:0]) |
              data_bits[BOL_BP_SCALE_W-1:0];
        end
        BOL_REG_BP_PRIOR: begin
          bp_prior_next = (bp_prior_reg & ~merge_mask[BOL_BP_PRIOR_W-1:0]) |
              data_bits[BOL_BP_PRIOR_W-1:0];
        end
        BOL_REG_BP_RESERVE: begin
          bp_reserve_next = (bp_reserve_reg & ~merge_mask[RESERVE_W-1:0]) |
              data_bits[RESERVE_W-1:0];
        end
        BOL_REG_READOUT_LIMIT: begin
          readout_limit_next = (readout_limit_reg & ~merge_mask[READOUT_LIMIT_W-1:0]) |
              data_bits[READOUT_LIMIT_W-1:0];
        end
        BOL_REG_NUM_LOGICALS: begin
          if (geometry_writable) begin
            num_logicals_next = (num_logicals_reg & ~merge_mask[BOL_LOGICALS_W-1:0]) |
                data_bits[BOL_LOGICALS_W-1:0];
          end
        end
        BOL_REG_NUM_QUBITS: begin
          if (geometry_writable) begin
            num_qubits_next = (num_qubits_reg & ~merge_mask[BOL_NQ_W-1:0]) |
                data_bits[BOL_NQ_W-1:0];
          end
        end
        BOL_REG_X_GENS: begin
          if (geometry_writable) begin
            x_gens_next = (x_gens_reg & ~merge_mask[BOL_NG_W-1:0]) | data_bits[BOL_NG_W-1:0];
          end
        end
        BOL_REG_Z_GENS: begin
          if (geometry_writable) begin
            z_gens_next = (z_gens_reg & ~merge_mask[BOL_NG_W-1:0]) | data_bits[BOL_NG_W-1:0];
          end
        end
        BOL_REG_BP_BEATS: begin
          if (geometry_writable) begin
            x_bp_beats_next = (x_bp_beats_reg & ~merge_mask[BOL_BP_BEATS_W-1:0]) |
                data_bits[BOL_BP_BEATS_W-1:0];
            z_bp_beats_next = (z_bp_beats_reg & ~merge_mask[Z_BEATS_LSB+:BOL_BP_BEATS_W]) |
                data_bits[Z_BEATS_LSB+:BOL_BP_BEATS_W];
          end
        end
        BOL_REG_IRQ_ENABLE: begin
          irq_enable_next = (irq_enable_reg & ~merge_mask[BOL_ERR_W-1:0]) |
              data_bits[BOL_ERR_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flip_cap_reg <= BOL_FLIP_CAP_RESET;
      deadline_reg <= BOL_DEADLINE_RESET;
      bp_iters_reg <= BOL_BP_ITERS_RESET;
      bp_scale_reg <= BOL_BP_SCALE_RESET;
      bp_prior_reg <= BOL_BP_PRIOR_RESET;
      bp_reserve_reg <= BOL_BP_RESERVE_RESET;
      readout_limit_reg <= BOL_READOUT_LIMIT_RESET;
      num_qubits_reg <= {BOL_NQ_W{1'b0}};
      x_gens_reg <= {BOL_NG_W{1'b0}};
      z_gens_reg <= {BOL_NG_W{1'b0}};
      num_logicals_reg <= {BOL_LOGICALS_W{1'b0}};
      x_bp_beats_reg <= {BOL_BP_BEATS_W{1'b0}};
      z_bp_beats_reg <= {BOL_BP_BEATS_W{1'b0}};
      irq_enable_reg <= {BOL_ERR_W{1'b0}};
    end else begin
      flip_cap_reg <= flip_cap_next;
      deadline_reg <= deadline_next;
      bp_iters_reg <= bp_iters_next;
      bp_scale_reg <= bp_scale_next;
      bp_prior_reg <= bp_prior_next;
      bp_reserve_reg <= bp_reserve_next;
      readout_limit_reg <= readout_limit_next;
      num_qubits_reg <= num_qubits_next;
      x_gens_reg <= x_gens_next;
      z_gens_reg <= z_gens_next;
      num_logicals_reg <= num_logicals_next;
      x_bp_beats_reg <= x_bp_beats_next;
      z_bp_beats_reg <= z_bp_beats_next;
      irq_enable_reg <= irq_enable_next;
    end
  end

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

  // Count events
  assign deadline_events = {ev_deadline_x & ev_deadline_z, ev_deadline_x ^ ev_deadline_z};
  assign readout_limit_events = {
    ev_readout_limit_x & ev_readout_limit_z, ev_readout_limit_x ^ ev_readout_limit_z
  };

  always @(posedge clk) begin
    if (!rst_n || do_counter_clear) begin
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
  assign errors_cleared = (write_fire && aw_addr_reg == BOL_REG_ERRORS) ?
      data_bits[BOL_ERR_W-1:0] : {BOL_ERR_W{1'b0}};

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

  // Read multiplexer
  always @* begin
    read_data = {DATA_W{1'b0}};
    read_resp = RESP_OKAY;
    case (s_axil_araddr)
      BOL_REG_ID: read_data = BOL_BUILD_ID;
      BOL_REG_FEATURES: read_data = FEATURES_VALUE;
      BOL_REG_SIZE: read_data = SIZE_VALUE;
      BOL_REG_CONTROL: read_data = {DATA_W{1'b0}};
      BOL_REG_STATUS: read_data[STATUS_W-1:0] = status_value;
      BOL_REG_VIOLATION: read_data = violation;
      BOL_REG_FLIP_CAP: read_data[FLIP_CAP_W-1:0] = flip_cap_reg;
      BOL_REG_DEADLINE: read_data[DEADLINE_W-1:0] = deadline_reg;
      BOL_REG_BP_ITERS: read_data[BOL_BP_ITERS_W-1:0] = bp_iters_reg;
      BOL_REG_BP_SCALE: read_data[BOL_BP_SCALE_W-1:0] = bp_scale_reg;
      BOL_REG_BP_PRIOR: read_data[BOL_BP_PRIOR_W-1:0] = bp_prior_reg;
      BOL_REG_BP_RESERVE: read_data[RESERVE_W-1:0] = bp_reserve_reg;
      BOL_REG_READOUT_LIMIT: read_data[READOUT_LIMIT_W-1:0] = readout_limit_reg;
      BOL_REG_NUM_LOGICALS: read_data[BOL_LOGICALS_W-1:0] = num_logicals_reg;
      BOL_REG_NUM_QUBITS: read_data[BOL_NQ_W-1:0] = num_qubits_reg;
      BOL_REG_X_GENS: read_data[BOL_NG_W-1:0] = x_gens_reg;
      BOL_REG_Z_GENS: read_data[BOL_NG_W-1:0] = z_gens_reg;
      BOL_REG_BP_BEATS: begin
        read_data[0+:BOL_BP_BEATS_W] = x_bp_beats_reg;
        read_data[Z_BEATS_LSB+:BOL_BP_BEATS_W] = z_bp_beats_reg;
      end
      BOL_REG_ROUNDS: read_data = rounds_reg;
      BOL_REG_OVERRUNS: read_data = overruns_reg;
      BOL_REG_DEADLINE_STOPS: read_data = deadline_stops_reg;
      BOL_REG_FRAMING_ERRORS: read_data = framing_errors_reg;
      BOL_REG_NO_CODE_ROUNDS: read_data = no_code_rounds_reg;
      BOL_REG_READOUTS: read_data = readouts_reg;
      BOL_REG_READOUT_LIMIT_STOPS: read_data = readout_limit_stops_reg;
      BOL_REG_ERRORS: read_data[BOL_ERR_W-1:0] = errors_reg;
      BOL_REG_IRQ_ENABLE: read_data[BOL_ERR_W-1:0] = irq_enable_reg;
      default: read_resp = RESP_SLVERR;
    endcase
  end

  // Return read data
  // Read data is sampled in the cycle the address is accepted, so a write
  // that takes effect in that cycle is not yet visible.
  always @* begin
    rvalid_next = rvalid_reg;
    if (rvalid_reg & s_axil_rready) begin
      rvalid_next = 1'b0;
    end
    if (ar_fire) begin
      rvalid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_reg <= 1'b1;
      rvalid_reg  <= 1'b0;
    end else begin
      arready_reg <= ~rvalid_next;
      rvalid_reg  <= rvalid_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rresp_reg <= RESP_OKAY;
    end else if (ar_fire) begin
      rresp_reg <= read_resp;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      rdata_reg <= read_data;
    end
  end

  // Gate handshakes with the reset input
  // The registers reach their reset values only at the end of the first
  // reset cycle, so the ports are gated to stay silent during that cycle.
  assign s_axil_awready = awready_reg & rst_n;
  assign s_axil_wready = wready_reg & rst_n;
  assign s_axil_bvalid = bvalid_reg & rst_n;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = arready_reg & rst_n;
  assign s_axil_rvalid = rvalid_reg & rst_n;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign params[BOL_PRM_FLIP_CAP_LSB+:FLIP_CAP_W] = flip_cap_reg;
  assign params[BOL_PRM_DEADLINE_LSB+:DEADLINE_W] = deadline_reg;
  assign params[BOL_PRM_BP_ITERS_LSB+:BOL_BP_ITERS_W] = bp_iters_reg;
  assign params[BOL_PRM_BP_SCALE_LSB+:BOL_BP_SCALE_W] = bp_scale_reg;
  assign params[BOL_PRM_BP_PRIOR_LSB+:BOL_BP_PRIOR_W] = bp_prior_reg;
  assign params[BOL_PRM_BP_RESERVE_LSB+:RESERVE_W] = bp_reserve_reg;
  assign params[BOL_PRM_READOUT_LIMIT_LSB+:READOUT_LIMIT_W] = readout_limit_reg;
  assign num_qubits = num_qubits_reg;
  assign x_gens = x_gens_reg;
  assign z_gens = z_gens_reg;
  assign num_logicals = num_logicals_reg;
  assign x_bp_beats = x_bp_beats_reg;
  assign z_bp_beats = z_bp_beats_reg;

  assign load_mode = (state_reg == STATE_LOAD_MODE) | (state_reg == STATE_COMMITTING);
  assign ingest_hold = state_reg != STATE_IDLE;
  assign code_valid = code_valid_reg;
  assign clear_start = clear_start_reg;
  assign frame_clear = frame_clear_reg;
  assign commit_request = commit_request_reg;
  assign irq = |(errors_reg & irq_enable_reg);

endmodule
