// Hash set stand-in for the collector proof

// Same ports and grant stage as the hash set. It remembers exactly which
// generators were queued since the last clear and answers every lookup from
// that, but may hold back any new lane for a replay or report the set full
// in any grant, so a set that fills at any time is covered. The hash set's
// own proof shows that the real set keeps these rules.
module bol_hash_set (
    clk,
    rst_n,
    clear,
    probe_insert,
    probe_valid,
    probe_gen,
    probe_first,
    probe_second,
    probe_ready,
    result_room,
    result_lanes,
    result_gen,
    result_full,
    busy,
    empty
);

  parameter integer PROBES = 4;
  parameter integer INDEX_W = 3;

  localparam integer GenW = 10;
  localparam integer Gens = 1 << INDEX_W;

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic probe_insert;
  input logic [PROBES-1:0] probe_valid;
  input logic [PROBES*GenW-1:0] probe_gen;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [PROBES*6-1:0] probe_first;
  input logic [PROBES*6-1:0] probe_second;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic probe_ready;
  input logic result_room;
  output logic [PROBES-1:0] result_lanes;
  output logic [PROBES*GenW-1:0] result_gen;
  output logic result_full;
  output logic busy;
  output logic empty;

  // Free choices, new in every cycle
  logic [PROBES-1:0] choose_add;
  logic [PROBES-1:0] choose_full;

  // Grant stage and contents
  logic stage_valid_reg;
  logic stage_insert_reg;
  logic [PROBES-1:0] stage_lanes_reg;
  logic [PROBES*GenW-1:0] stage_gen_reg;
  logic [Gens-1:0] stored;

  // Sort the lanes of the grant
  logic [PROBES-1:0] candidate;
  logic [PROBES-1:0] missing;

  always_comb begin
    for (int p = 0; p < PROBES; p++) begin
      missing[p]   = stage_lanes_reg[p] && !stored[stage_gen_reg[p*GenW+:INDEX_W]];
      candidate[p] = missing[p];
      for (int q = 0; q < p; q++) begin
        if (stage_lanes_reg[q] && stage_gen_reg[q*GenW+:GenW] == stage_gen_reg[p*GenW+:GenW]) begin
          candidate[p] = 1'b0;
        end
      end
    end
  end

  wire fire = stage_valid_reg && result_room;
  wire [PROBES-1:0] full_lanes = candidate & choose_full & {PROBES{stage_insert_reg}};
  wire full = fire && |full_lanes;
  wire [PROBES-1:0] added = {PROBES{fire && stage_insert_reg}} & candidate & ~full_lanes & choose_add;
  wire [PROBES-1:0] blocked = candidate & ~full_lanes & ~choose_add & {PROBES{stage_insert_reg}};
  wire replay = fire && !full && |blocked;
  wire load = probe_ready && |probe_valid;

  assign probe_ready = !stage_valid_reg || fire && !full && !(|blocked);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid_reg <= 1'b0;
    end else if (load) begin
      stage_valid_reg <= 1'b1;
    end else if (fire && !replay) begin
      stage_valid_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      stage_insert_reg <= probe_insert;
      stage_lanes_reg <= probe_valid;
      stage_gen_reg <= probe_gen;
    end else if (replay) begin
      stage_lanes_reg <= blocked;
    end
  end

  // Record the added generators
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stored <= '0;
    end else begin
      for (int p = 0; p < PROBES; p++) begin
        if (added[p]) begin
          stored[stage_gen_reg[p*GenW+:INDEX_W]] <= 1'b1;
        end
      end
    end
  end

  assign result_lanes = {PROBES{fire}} & (stage_insert_reg ? added : missing);
  assign result_gen = stage_gen_reg;
  assign result_full = full;
  assign busy = stage_valid_reg;
  assign empty = stored == '0;

endmodule
