// BP posterior write-back

module bol_bp_proc_writeback (
    clk,
    rst_n,
    flush,
    iteration_begin,
    final_push,
    final_result,
    extr_valid,
    extr_last,
    extr_port_valid,
    extr_edge,
    extr_value,
    extr_hard,
    write_posterior,
    sign_changed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Field widths
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer POST_W = BOL_BP_POST_W;
  localparam integer MAG_W = BOL_BP_MAG_W;
  localparam integer EDGE_W = BOL_BP_EDGE_W;
  localparam integer SUM_W = POST_W + 1;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer RESULT_W = STATE_SGN_LSB;

  // Write-back timing
  // A beat reaches the processor two cycles after its schedule read and its
  // posteriors one cycle later, and the new posterior leaves DELAY + 2 cycles
  // after the schedule read, so T waits DELAY - 3 cycles after its own stage.
  localparam integer HOLD_STAGES = BOL_BP_DELAY - 3;
  localparam integer QUEUE_DEPTH = BOL_BP_DELAY - 4;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam [POST_W-1:0] POST_MAX = 8'sd127;
  localparam [POST_W-1:0] POST_MIN = -8'sd127;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire iteration_begin;
  input wire final_push;
  input wire [RESULT_W-1:0] final_result;
  input wire extr_valid;
  input wire extr_last;
  input wire [PORTS-1:0] extr_port_valid;
  input wire [PORTS*EDGE_W-1:0] extr_edge;
  input wire [PORTS*POST_W-1:0] extr_value;
  input wire [PORTS-1:0] extr_hard;
  output wire [PORTS*POST_W-1:0] write_posterior;
  output wire sign_changed;

  genvar stage;

  // Saturate a sum to the posterior range
  function [POST_W-1:0] saturate;
    input [SUM_W-1:0] sum;
    begin
      if (!sum[SUM_W-1] && sum[SUM_W-2:0] > POST_MAX) begin
        saturate = POST_MAX;
      end else if (sum[SUM_W-1] && sum[SUM_W-2:0] < POST_MIN) begin
        saturate = POST_MIN;
      end else begin
        saturate = sum[POST_W-1:0];
      end
    end
  endfunction

  // Queue finished checks until their write-back
  reg [RESULT_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  wire queue_pop;
  wire [QUEUE_COUNT_W-1:0] queue_slot = queue_count_reg - {{(QUEUE_COUNT_W - 1) {1'b0}}, queue_pop};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      queue_count_reg <= queue_slot + {{(QUEUE_COUNT_W - 1) {1'b0}}, final_push};
    end
  end

  // The entry past the end shifts in as don't-care
  wire [RESULT_W-1:0] queue_next[0:QUEUE_DEPTH-1];

  generate
    for (stage = 0; stage < QUEUE_DEPTH; stage = stage + 1) begin : g_queue
      if (stage < QUEUE_DEPTH - 1) begin : g_shift
        assign queue_next[stage] = queue_reg[stage+1];
      end else begin : g_tail
        assign queue_next[stage] = queue_reg[stage];
      end

      always @(posedge clk) begin
        if (final_push && queue_slot == stage) begin
          queue_reg[stage] <= final_result;
        end else if (queue_pop) begin
          queue_reg[stage] <= queue_next[stage];
        end
      end
    end
  endgenerate

  // Hold T and the edge until the write-back
  reg [HOLD_STAGES-1:0] hold_beat_reg;
  reg [HOLD_STAGES-1:0] hold_last_reg;
  reg [PORTS-1:0] hold_port_valid_reg[0:HOLD_STAGES-1];
  reg [PORTS*POST_W-1:0] hold_value_reg[0:HOLD_STAGES-1];
  reg [PORTS*EDGE_W-1:0] hold_edge_reg[0:HOLD_STAGES-1];
  reg [PORTS-1:0] hold_hard_reg[0:HOLD_STAGES-1];

  always @(posedge clk) begin : p_hold_control
    integer index;
    if (!rst_n || flush) begin
      hold_beat_reg <= {HOLD_STAGES{1'b0}};
      hold_last_reg <= {HOLD_STAGES{1'b0}};
      for (index = 0; index < HOLD_STAGES; index = index + 1) begin
        hold_port_valid_reg[index] <= {PORTS{1'b0}};
      end
    end else begin
      hold_beat_reg[0] <= extr_valid;
      hold_last_reg[0] <= extr_last;
      hold_port_valid_reg[0] <= extr_port_valid;
      for (index = 1; index < HOLD_STAGES; index = index + 1) begin
        hold_beat_reg[index] <= hold_beat_reg[index-1];
        hold_last_reg[index] <= hold_last_reg[index-1];
        hold_port_valid_reg[index] <= hold_port_valid_reg[index-1];
      end
    end
  end

  always @(posedge clk) begin : p_hold_data
    integer index;
    hold_value_reg[0] <= extr_value;
    hold_edge_reg[0]  <= extr_edge;
    hold_hard_reg[0]  <= extr_hard;
    for (index = 1; index < HOLD_STAGES; index = index + 1) begin
      hold_value_reg[index] <= hold_value_reg[index-1];
      hold_edge_reg[index]  <= hold_edge_reg[index-1];
      hold_hard_reg[index]  <= hold_hard_reg[index-1];
    end
  end

  // New posteriors L = sat(T + R) (stage DELAY + 2)
  wire write_beat = hold_beat_reg[HOLD_STAGES-1];
  wire [PORTS-1:0] write_port_valid = hold_port_valid_reg[HOLD_STAGES-1];
  wire [PORTS*POST_W-1:0] write_value = hold_value_reg[HOLD_STAGES-1];
  wire [PORTS*EDGE_W-1:0] write_edge = hold_edge_reg[HOLD_STAGES-1];
  wire [PORTS-1:0] write_hard = hold_hard_reg[HOLD_STAGES-1];
  wire [RESULT_W-1:0] head = queue_reg[0];
  wire [MAG_W-1:0] head_m1 = head[STATE_M1_LSB+:MAG_W];
  wire [MAG_W-1:0] head_m2 = head[STATE_M2_LSB+:MAG_W];
  wire [EDGE_W-1:0] head_idx = head[STATE_IDX_LSB+:EDGE_W];
  wire head_par = head[STATE_PAR_BIT];
  reg [PORTS*POST_W-1:0] new_posterior;
  reg [PORTS-1:0] new_sign_changed;

  assign queue_pop = write_beat && hold_last_reg[HOLD_STAGES-1];

  always @(*) begin : p_new_posteriors
    integer k;
    reg [POST_W-1:0] value;
    reg [SUM_W-1:0] value_wide;
    reg [SUM_W-1:0] message_wide;
    reg [POST_W-1:0] result;
    for (k = 0; k < PORTS; k = k + 1) begin
      value = write_value[k*POST_W+:POST_W];
      value_wide = {value[POST_W-1], value};
      message_wide = {
        {(SUM_W - MAG_W) {1'b0}}, (write_edge[k*EDGE_W+:EDGE_W] == head_idx) ? head_m2 : head_m1
      };
      result = saturate((head_par ^ value[POST_W-1]) ? value_wide - message_wide :
                        value_wide + message_wide);
      new_posterior[k*POST_W+:POST_W] = result;
      new_sign_changed[k] = write_port_valid[k] && (result[POST_W-1] != write_hard[k]);
    end
  end

  reg [PORTS*POST_W-1:0] write_posterior_reg;
  reg sign_changed_reg;

  always @(posedge clk) begin
    write_posterior_reg <= new_posterior;
  end

  always @(posedge clk) begin
    if (!rst_n || flush || iteration_begin) begin
      sign_changed_reg <= 1'b0;
    end else if (write_beat && new_sign_changed != {PORTS{1'b0}}) begin
      sign_changed_reg <= 1'b1;
    end
  end

  assign write_posterior = write_posterior_reg;
  assign sign_changed = sign_changed_reg;

endmodule
