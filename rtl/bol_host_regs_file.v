// Host register file

module bol_host_regs_file (
    clk,
    rst_n,
    write_fire,
    write_addr,
    write_data,
    write_strb,
    geometry_writable,
    s_axil_araddr,
    read_data,
    read_resp,
    status_value,
    violation,
    rounds,
    overruns,
    deadline_stops,
    framing_errors,
    no_code_rounds,
    readouts,
    readout_limit_stops,
    errors,
    errors_cleared,
    irq_enable,
    params,
    num_qubits,
    x_gens,
    z_gens,
    num_logicals,
    x_bp_beats,
    z_bp_beats,
    window_value_ok,
    window_pending,
    window_active,
    soft_value_ok
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer MAX_LOGICALS = 256;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  input wire clk;
  input wire rst_n;
  input wire write_fire;
  input wire [BOL_REG_ADDR_W-1:0] write_addr;
  input wire [WRITE_W-1:0] write_data;
  input wire [STRB_W-1:0] write_strb;
  input wire geometry_writable;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_araddr;
  output reg [DATA_W-1:0] read_data;
  output reg [2-1:0] read_resp;
  input wire [STATUS_W-1:0] status_value;
  input wire [32-1:0] violation;
  input wire [COUNTER_W-1:0] rounds;
  input wire [COUNTER_W-1:0] overruns;
  input wire [COUNTER_W-1:0] deadline_stops;
  input wire [COUNTER_W-1:0] framing_errors;
  input wire [COUNTER_W-1:0] no_code_rounds;
  input wire [COUNTER_W-1:0] readouts;
  input wire [COUNTER_W-1:0] readout_limit_stops;
  input wire [BOL_ERR_W-1:0] errors;
  output wire [BOL_ERR_W-1:0] errors_cleared;
  output wire [BOL_ERR_W-1:0] irq_enable;
  output wire [BOL_PARAMS_W-1:0] params;
  output wire [BOL_NQ_W-1:0] num_qubits;
  output wire [BOL_NG_W-1:0] x_gens;
  output wire [BOL_NG_W-1:0] z_gens;
  output wire [BOL_LOGICALS_W-1:0] num_logicals;
  output wire [BOL_BP_BEATS_W-1:0] x_bp_beats;
  output wire [BOL_BP_BEATS_W-1:0] z_bp_beats;
  output wire window_value_ok;
  output wire window_pending;
  input wire window_active;
  output wire soft_value_ok;

  // Bus responses
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Build constants
  localparam integer FEATURES_LOGICALS_LSB = 16;
  localparam [DATA_W-1:0] FEATURES_VALUE =
      ((HAS_READOUT != 0) ? MAX_LOGICALS * (2 ** FEATURES_LOGICALS_LSB) : 0) +
      BOL_DEADLINE_GUARD * 256 + NUM_ENGINES * 16 +
      ((HAS_SOFT != 0) ? 2 ** BOL_FEATURES_SOFT_BIT : 0) + ((HAS_WINDOW != 0) ? 4 : 0) +
      ((HAS_READOUT != 0) ? 2 : 0) + ((HAS_BP != 0) ? 1 : 0);
  localparam [DATA_W-1:0] SIZE_VALUE = MAX_GENS * 65536 + MAX_QUBITS;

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

  // Interrupt enables
  reg [BOL_ERR_W-1:0] irq_enable_reg;
  reg [BOL_ERR_W-1:0] irq_enable_next;

  // Pending window, 1 for two layers
  reg window_pending_reg;
  reg window_pending_next;
  wire [BOL_WINDOW_W-1:0] window_written;
  wire [BOL_WINDOW_W-1:0] window_pending_value;
  wire [BOL_WINDOW_W-1:0] window_active_value;

  // Soft mode and the LLR tables
  // Frames latch the active table. The host fills the shadow table and
  // copies it whole with LLR_APPLY, so no frame sees a half-written table.
  localparam integer LLR_REGS = 4;
  localparam integer LLR_PER_REG = 4;
  localparam integer LLR_BYTE_W = 8;
  reg soft_reg;
  reg soft_next;
  reg [BOL_LLR_TABLE_W-1:0] llr_shadow_reg;
  reg [BOL_LLR_TABLE_W-1:0] llr_table_reg;
  wire llr_apply;
  wire [LLR_REGS-1:0] shadow_select;
  wire [LLR_REGS*DATA_W-1:0] llr_shadow_words;
  wire [LLR_REGS*DATA_W-1:0] llr_table_words;

  wire [WRITE_W-1:0] merge_mask;
  // No writable field reaches the top byte.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_W-1:0] data_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BOL_BP_ITERS_W-1:0] bp_iters_written;

  // Byte strobes
  assign merge_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  assign data_bits = write_data & merge_mask;

  // Clear written error bits
  assign errors_cleared = (write_fire && write_addr == BOL_REG_ERRORS) ?
      data_bits[BOL_ERR_W-1:0] : {BOL_ERR_W{1'b0}};

  // Check a written window
  // Only byte 0 holds the value, so a write without its strobe changes
  // nothing and is answered with OKAY.
  assign window_written = write_data[BOL_WINDOW_W-1:0];
  assign window_value_ok = ~write_strb[0] | (window_written == BOL_WINDOW_SINGLE) |
      ((HAS_WINDOW != 0) & (window_written == BOL_WINDOW_TWO_LAYERS));

  // Refuse soft mode without soft reliabilities
  // Only bit 0 is held, so a write without strobe 0 changes nothing and is
  // answered with OKAY, as for WINDOW.
  assign soft_value_ok = ~write_strb[0] | ~write_data[0] | (HAS_SOFT != 0);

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
    window_pending_next = window_pending_reg;
    soft_next = soft_reg;

    if (write_fire) begin
      case (write_addr)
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
        BOL_REG_WINDOW: begin
          if (write_strb[0] & window_value_ok) begin
            window_pending_next = window_written == BOL_WINDOW_TWO_LAYERS;
          end
        end
        BOL_REG_SOFT: begin
          if (write_strb[0] & soft_value_ok) begin
            soft_next = write_data[0];
          end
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
      window_pending_reg <= 1'b0;
      soft_reg <= 1'b0;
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
      window_pending_reg <= window_pending_next;
      soft_reg <= soft_next;
    end
  end

  // Copy the shadow table on LLR_APPLY
  // The bit acts beside any other CONTROL bit.
  assign llr_apply = write_fire & (write_addr == BOL_REG_CONTROL) & write_strb[0] &
      write_data[BOL_CTL_LLR_APPLY];

  // Write LLR entries, one byte strobe each
  assign shadow_select[0] = write_fire & (write_addr == BOL_REG_LLR_SHADOW0);
  assign shadow_select[1] = write_fire & (write_addr == BOL_REG_LLR_SHADOW1);
  assign shadow_select[2] = write_fire & (write_addr == BOL_REG_LLR_SHADOW2);
  assign shadow_select[3] = write_fire & (write_addr == BOL_REG_LLR_SHADOW3);

  genvar entry;
  generate
    for (entry = 0; entry < BOL_CLASSES; entry = entry + 1) begin : g_llr
      localparam integer REG_INDEX = entry / LLR_PER_REG;
      localparam integer BYTE_INDEX = entry % LLR_PER_REG;
      localparam integer ENTRY_LSB = entry * BOL_LLR_W;
      localparam integer WORD_LSB = REG_INDEX * DATA_W + BYTE_INDEX * LLR_BYTE_W;
      wire shadow_write;
      assign shadow_write = shadow_select[REG_INDEX] & write_strb[BYTE_INDEX];

      always @(posedge clk) begin
        if (!rst_n) begin
          llr_shadow_reg[ENTRY_LSB+:BOL_LLR_W] <= BOL_LLR_RESET;
          llr_table_reg[ENTRY_LSB+:BOL_LLR_W]  <= BOL_LLR_RESET;
        end else begin
          if (shadow_write) begin
            llr_shadow_reg[ENTRY_LSB+:BOL_LLR_W] <= write_data[BYTE_INDEX*LLR_BYTE_W+:BOL_LLR_W];
          end
          if (llr_apply) begin
            llr_table_reg[ENTRY_LSB+:BOL_LLR_W] <= llr_shadow_reg[ENTRY_LSB+:BOL_LLR_W];
          end
        end
      end

      // Place each entry in its byte, bit 7 reading 0
      assign llr_shadow_words[WORD_LSB+:LLR_BYTE_W] = {1'b0, llr_shadow_reg[ENTRY_LSB+:BOL_LLR_W]};
      assign llr_table_words[WORD_LSB+:LLR_BYTE_W]  = {1'b0, llr_table_reg[ENTRY_LSB+:BOL_LLR_W]};
    end
  endgenerate

  // Window fields as read
  assign window_pending_value = window_pending_reg ? BOL_WINDOW_TWO_LAYERS : BOL_WINDOW_SINGLE;
  assign window_active_value  = window_active ? BOL_WINDOW_TWO_LAYERS : BOL_WINDOW_SINGLE;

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
      BOL_REG_ROUNDS: read_data = rounds;
      BOL_REG_OVERRUNS: read_data = overruns;
      BOL_REG_DEADLINE_STOPS: read_data = deadline_stops;
      BOL_REG_FRAMING_ERRORS: read_data = framing_errors;
      BOL_REG_NO_CODE_ROUNDS: read_data = no_code_rounds;
      BOL_REG_READOUTS: read_data = readouts;
      BOL_REG_READOUT_LIMIT_STOPS: read_data = readout_limit_stops;
      BOL_REG_ERRORS: read_data[BOL_ERR_W-1:0] = errors;
      BOL_REG_IRQ_ENABLE: read_data[BOL_ERR_W-1:0] = irq_enable_reg;
      BOL_REG_WINDOW: begin
        read_data[0+:BOL_WINDOW_W] = window_pending_value;
        read_data[BOL_WINDOW_EFFECTIVE_LSB+:BOL_WINDOW_W] = window_active_value;
      end
      BOL_REG_SOFT: read_data[0] = soft_reg;
      BOL_REG_LLR_SHADOW0: read_data = llr_shadow_words[0*DATA_W+:DATA_W];
      BOL_REG_LLR_SHADOW1: read_data = llr_shadow_words[1*DATA_W+:DATA_W];
      BOL_REG_LLR_SHADOW2: read_data = llr_shadow_words[2*DATA_W+:DATA_W];
      BOL_REG_LLR_SHADOW3: read_data = llr_shadow_words[3*DATA_W+:DATA_W];
      BOL_REG_LLR_TABLE0: read_data = llr_table_words[0*DATA_W+:DATA_W];
      BOL_REG_LLR_TABLE1: read_data = llr_table_words[1*DATA_W+:DATA_W];
      BOL_REG_LLR_TABLE2: read_data = llr_table_words[2*DATA_W+:DATA_W];
      BOL_REG_LLR_TABLE3: read_data = llr_table_words[3*DATA_W+:DATA_W];
      default: read_resp = RESP_SLVERR;
    endcase
  end


  assign params[BOL_PRM_FLIP_CAP_LSB+:FLIP_CAP_W] = flip_cap_reg;
  assign params[BOL_PRM_DEADLINE_LSB+:DEADLINE_W] = deadline_reg;
  assign params[BOL_PRM_BP_ITERS_LSB+:BOL_BP_ITERS_W] = bp_iters_reg;
  assign params[BOL_PRM_BP_SCALE_LSB+:BOL_BP_SCALE_W] = bp_scale_reg;
  assign params[BOL_PRM_BP_PRIOR_LSB+:BOL_BP_PRIOR_W] = bp_prior_reg;
  assign params[BOL_PRM_BP_RESERVE_LSB+:RESERVE_W] = bp_reserve_reg;
  assign params[BOL_PRM_READOUT_LIMIT_LSB+:READOUT_LIMIT_W] = readout_limit_reg;
  assign params[BOL_PRM_SOFT_BIT] = soft_reg;
  assign params[BOL_PRM_LLR_LSB+:BOL_LLR_TABLE_W] = llr_table_reg;
  assign num_qubits = num_qubits_reg;
  assign x_gens = x_gens_reg;
  assign z_gens = z_gens_reg;
  assign num_logicals = num_logicals_reg;
  assign x_bp_beats = x_bp_beats_reg;
  assign z_bp_beats = z_bp_beats_reg;
  assign irq_enable = irq_enable_reg;
  assign window_pending = window_pending_reg;

endmodule
