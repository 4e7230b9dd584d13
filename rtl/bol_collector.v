// Candidate collector

module bol_collector (
    clk,
    rst_n,
    num_gens,
    num_checks,
    epoch_start,
    epoch_first,
    abort,
    live,
    changed_valid,
    changed_checks,
    changed_mask,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    adj_rd_en,
    adj_rd_index,
    disp_valid,
    disp_gen,
    busy,
    done
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BOL_NG_W-1:0] num_gens;
  input wire epoch_start;
  // The port name abort is also a C library name, which the lint flags
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  output wire c2g_rd_en;
  output wire [BOL_CHECK_W-1:0] c2g_rd_index;
  output wire [NUM_ENGINES-1:0] adj_rd_en;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES-1:0] disp_valid;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen;
  output wire busy;
  output wire done;

  // The check walk is not built yet, so its inputs are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_NG_W-1:0] num_checks;
  input wire epoch_first;
  input wire [MAX_GENS-1:0] live;
  input wire changed_valid;
  input wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  input wire [BOL_MAX_ADJ-1:0] changed_mask;
  input wire [BOL_C2G_W-1:0] c2g_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // States
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SWEEP = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;

  localparam [BOL_NG_W-1:0] GROUP_STEP = NUM_ENGINES[BOL_NG_W-1:0];

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [BOL_NG_W-1:0] sweep_base_reg;
  reg [BOL_NG_W-1:0] sweep_base_next;
  reg [NUM_ENGINES-1:0] disp_valid_reg;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen_reg;
  reg done_reg;

  // Sweep path
  wire sweep_active = state_reg == STATE_SWEEP;
  wire sweep_last = sweep_base_reg + GROUP_STEP >= num_gens;
  reg [NUM_ENGINES-1:0] sweep_issue;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] sweep_gen;

  // Issue one aligned group, engine e taking base + e
  always @(*) begin : p_sweep_group
    integer e;
    reg [BOL_NG_W-1:0] gen;
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      gen = sweep_base_reg + e[BOL_NG_W-1:0];
      sweep_issue[e] = sweep_active && !abort && gen < num_gens;
      sweep_gen[e*BOL_GEN_W+:BOL_GEN_W] = gen[BOL_GEN_W-1:0];
    end
  end

  // Control
  always @(*) begin
    state_next = state_reg;
    sweep_base_next = sweep_base_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (epoch_start) begin
          state_next = STATE_SWEEP;
          sweep_base_next = {BOL_NG_W{1'b0}};
        end
      end
      STATE_SWEEP: begin
        sweep_base_next = sweep_base_reg + GROUP_STEP;
        if (sweep_last) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        state_next = STATE_IDLE;
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase

    // Restart on a new epoch, stop on abort
    if (epoch_start && state_reg != STATE_IDLE) begin
      state_next = STATE_SWEEP;
      sweep_base_next = {BOL_NG_W{1'b0}};
    end
    if (abort) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      sweep_base_reg <= {BOL_NG_W{1'b0}};
      done_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      sweep_base_reg <= sweep_base_next;
      done_reg <= state_reg == STATE_DRAIN && !abort && !epoch_start;
    end
  end

  // Dispatch to the engines one cycle after the adjacency read
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      disp_valid_reg <= {NUM_ENGINES{1'b0}};
    end else begin
      disp_valid_reg <= sweep_issue;
    end
  end

  always @(posedge clk) begin
    disp_gen_reg <= sweep_gen;
  end

  assign adj_rd_en = sweep_issue;
  assign adj_rd_index = sweep_gen;
  assign disp_valid = disp_valid_reg;
  assign disp_gen = disp_gen_reg;
  assign c2g_rd_en = 1'b0;
  assign c2g_rd_index = {BOL_CHECK_W{1'b0}};
  assign busy = state_reg != STATE_IDLE;
  assign done = done_reg;

endmodule
