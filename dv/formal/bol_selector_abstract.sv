// Selector stand-in for the lane proof

// Same ports and latencies as the selector. It keeps one entry per
// generator, written by every engine result and dropped by a clear or by a
// result of rank 0, and names at sel_done the entry of highest rank, the
// lower generator on a tie. A clear during a selection ends it with nothing
// found, as in the selector. The selector's own proof shows that the real
// selector names the same candidate.
module bol_selector (
    clk,
    rst_n,
    clear,
    upd_valid,
    upd_gen,
    upd_rank,
    upd_mask,
    sel_start,
    sel_done,
    sel_found,
    sel_gen,
    sel_rank,
    sel_mask,
    empty
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic [NUM_ENGINES-1:0] upd_valid;
  input logic [NUM_ENGINES*BOL_GEN_W-1:0] upd_gen;
  input logic [NUM_ENGINES*BOL_RANK_W-1:0] upd_rank;
  input logic [NUM_ENGINES*BOL_MASK_W-1:0] upd_mask;
  input logic sel_start;
  output logic sel_done;
  output logic sel_found;
  output logic [BOL_GEN_W-1:0] sel_gen;
  output logic [BOL_RANK_W-1:0] sel_rank;
  output logic [BOL_MASK_W-1:0] sel_mask;
  output logic empty;

  localparam integer SELECT_LATENCY = 4;

  // Entries
  logic [  MAX_GENS-1:0] valid_reg;
  logic [BOL_RANK_W-1:0] rank_reg  [MAX_GENS];
  logic [BOL_MASK_W-1:0] mask_reg  [MAX_GENS];

  for (genvar gen = 0; gen < MAX_GENS; gen++) begin : g_entry
    logic hit;
    logic [BOL_RANK_W-1:0] hit_rank;
    logic [BOL_MASK_W-1:0] hit_mask;

    always_comb begin
      hit = 1'b0;
      hit_rank = '0;
      hit_mask = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (upd_valid[engine] && int'(upd_gen[engine*BOL_GEN_W+:BOL_GEN_W]) == gen) begin
          hit = 1'b1;
          hit_rank = hit_rank | upd_rank[engine*BOL_RANK_W+:BOL_RANK_W];
          hit_mask = hit_mask | upd_mask[engine*BOL_MASK_W+:BOL_MASK_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        valid_reg[gen] <= 1'b0;
      end else if (hit) begin
        valid_reg[gen] <= hit_rank != '0;
      end
      if (hit) begin
        rank_reg[gen] <= hit_rank;
        mask_reg[gen] <= hit_mask;
      end
    end
  end

  // Empty follows the entries by one cycle and a clear at once, as the
  // selector's registered total does
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      empty <= 1'b1;
    end else begin
      empty <= valid_reg == '0;
    end
  end

  // Best entry
  logic best_found;
  logic [BOL_GEN_W-1:0] best_gen;
  logic [BOL_RANK_W-1:0] best_rank;
  logic [BOL_MASK_W-1:0] best_mask;

  always_comb begin
    best_found = 1'b0;
    best_gen   = '0;
    best_rank  = '0;
    best_mask  = '0;
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      if (valid_reg[gen] && (!best_found || rank_reg[gen] > best_rank)) begin
        best_found = 1'b1;
        best_gen   = BOL_GEN_W'(gen);
        best_rank  = rank_reg[gen];
        best_mask  = mask_reg[gen];
      end
    end
  end

  // Selection, named in the last stage unless a clear came since its start
  logic [SELECT_LATENCY-1:0] stage_reg;
  logic cleared_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= '0;
    end else begin
      stage_reg <= {stage_reg[SELECT_LATENCY-2:0], sel_start};
    end
    if (sel_start) begin
      cleared_reg <= clear;
    end else if (clear) begin
      cleared_reg <= 1'b1;
    end
  end

  wire named = best_found && !cleared_reg && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_found <= 1'b0;
      sel_gen   <= '0;
      sel_rank  <= '0;
      sel_mask  <= '0;
    end else if (stage_reg[SELECT_LATENCY-2]) begin
      sel_found <= named;
      sel_gen   <= named ? best_gen : '0;
      sel_rank  <= named ? best_rank : '0;
      sel_mask  <= named ? best_mask : '0;
    end
  end

  assign sel_done = stage_reg[SELECT_LATENCY-1];

  // Take no result while a selection is in flight
  always_ff @(posedge clk) begin
    if (rst_n && (sel_start || stage_reg[SELECT_LATENCY-2:0] != '0)) begin
      no_update_in_selection : assert (upd_valid == '0);
    end
  end

endmodule
