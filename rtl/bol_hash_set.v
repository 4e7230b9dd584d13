// Candidate hash set

module bol_hash_set (
    clk,
    rst_n,
    clear,
    probe_insert,
    probe_valid,
    probe_gen,
    probe_first,
    probe_second,
    probe_hit,
    probe_added,
    probe_retry,
    probe_full,
    empty
);

  parameter integer PROBES = 8;
  // Stored index bits, enough for the build's generators
  parameter integer INDEX_W = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Set geometry
  localparam integer BUCKETS = 64;
  localparam integer BUCKET_W = 6;
  localparam integer WAYS = 4;
  localparam integer OCCUPANCY_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire probe_insert;
  input wire [PROBES-1:0] probe_valid;
  input wire [PROBES*BOL_GEN_W-1:0] probe_gen;
  input wire [PROBES*BUCKET_W-1:0] probe_first;
  input wire [PROBES*BUCKET_W-1:0] probe_second;
  output wire [PROBES-1:0] probe_hit;
  output wire [PROBES-1:0] probe_added;
  output wire [PROBES-1:0] probe_retry;
  output wire [PROBES-1:0] probe_full;
  output wire empty;

  // Entry store, one row of ways per bucket
  localparam integer ROW_W = WAYS * INDEX_W;

  wire [BUCKETS*WAYS-1:0] valid_rows;
  wire [BUCKETS*ROW_W-1:0] gen_rows;
  reg empty_reg;

  function [OCCUPANCY_W-1:0] occupancy;
    input [WAYS-1:0] ways;
    begin
      occupancy = {2'b00, ways[0]} + {2'b00, ways[1]} + {2'b00, ways[2]} + {2'b00, ways[3]};
    end
  endfunction

  // Lowest free way, one-hot
  function [WAYS-1:0] free_way;
    input [WAYS-1:0] ways;
    begin
      free_way = ~ways & (ways + 1'b1);
    end
  endfunction

  // Look up both candidate buckets of each probe
  reg [         PROBES-1:0] stored;
  reg [         PROBES-1:0] repeated;
  reg [         PROBES-1:0] both_full;
  reg [         PROBES-1:0] wants;
  reg [         PROBES-1:0] blocked;
  reg [PROBES*BUCKET_W-1:0] target;
  reg [    PROBES*WAYS-1:0] target_way;

  always @(*) begin : p_lookup
    integer p;
    integer q;
    integer w;
    integer b;
    reg [BUCKET_W-1:0] first;
    reg [BUCKET_W-1:0] second;
    reg [BOL_GEN_W-1:0] gen;
    reg [WAYS-1:0] first_valid;
    reg [WAYS-1:0] second_valid;
    reg [ROW_W-1:0] first_gens;
    reg [ROW_W-1:0] second_gens;
    reg take_second;
    for (p = 0; p < PROBES; p = p + 1) begin
      first = probe_first[p*BUCKET_W+:BUCKET_W];
      second = probe_second[p*BUCKET_W+:BUCKET_W];
      gen = probe_gen[p*BOL_GEN_W+:BOL_GEN_W];
      // Read both rows as AND-OR selects
      first_valid = {WAYS{1'b0}};
      second_valid = {WAYS{1'b0}};
      first_gens = {ROW_W{1'b0}};
      second_gens = {ROW_W{1'b0}};
      for (b = 0; b < BUCKETS; b = b + 1) begin
        first_valid = first_valid | ({WAYS{first == b[BUCKET_W-1:0]}} & valid_rows[b*WAYS+:WAYS]);
        second_valid = second_valid | ({WAYS{second == b[BUCKET_W-1:0]}} & valid_rows[b*WAYS+:WAYS]);
        first_gens = first_gens | ({ROW_W{first == b[BUCKET_W-1:0]}} & gen_rows[b*ROW_W+:ROW_W]);
        second_gens = second_gens | ({ROW_W{second == b[BUCKET_W-1:0]}} & gen_rows[b*ROW_W+:ROW_W]);
      end
      stored[p] = 1'b0;
      for (w = 0; w < WAYS; w = w + 1) begin
        if (first_valid[w] && first_gens[w*INDEX_W+:INDEX_W] == gen[INDEX_W-1:0]) begin
          stored[p] = 1'b1;
        end
        if (second_valid[w] && second_gens[w*INDEX_W+:INDEX_W] == gen[INDEX_W-1:0]) begin
          stored[p] = 1'b1;
        end
      end

      // Drop a copy of a generator that an earlier probe carries
      repeated[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        if (probe_valid[q] && probe_gen[q*BOL_GEN_W+:BOL_GEN_W] == gen) begin
          repeated[p] = probe_insert;
        end
      end

      // Take the emptier bucket, the first on a tie
      both_full[p] = (&first_valid) && (&second_valid);
      take_second = occupancy(second_valid) < occupancy(first_valid);
      target[p*BUCKET_W+:BUCKET_W] = take_second ? second : first;
      target_way[p*WAYS+:WAYS] = free_way(take_second ? second_valid : first_valid);
      wants[p] = probe_valid[p] && probe_insert && !stored[p] && !repeated[p] && !both_full[p];
    end

    // Hold back a probe whose bucket an earlier probe fills this cycle
    // Comparing against every earlier request, granted or not, keeps the
    // grant out of a chain. The lowest request always proceeds.
    for (p = 0; p < PROBES; p = p + 1) begin
      blocked[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        if (wants[q] && target[q*BUCKET_W+:BUCKET_W] == target[p*BUCKET_W+:BUCKET_W]) begin
          blocked[p] = wants[p];
        end
      end
    end
  end

  wire [PROBES-1:0] added = wants & ~blocked;

  // Write the granted probes, at most one per bucket
  genvar bucket;
  generate
    for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin : g_bucket
      reg [WAYS-1:0] valid_reg;
      reg [ROW_W-1:0] gen_reg;
      reg [WAYS-1:0] write_way;
      reg [INDEX_W-1:0] write_gen;

      always @(*) begin : p_write
        integer p;
        write_way = {WAYS{1'b0}};
        write_gen = {INDEX_W{1'b0}};
        for (p = 0; p < PROBES; p = p + 1) begin
          if (added[p] && target[p*BUCKET_W+:BUCKET_W] == bucket) begin
            write_way = write_way | target_way[p*WAYS+:WAYS];
            write_gen = write_gen | probe_gen[p*BOL_GEN_W+:INDEX_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          valid_reg <= {WAYS{1'b0}};
        end else begin
          valid_reg <= valid_reg | write_way;
        end
      end

      always @(posedge clk) begin : p_write_gen
        integer w;
        for (w = 0; w < WAYS; w = w + 1) begin
          if (write_way[w]) begin
            gen_reg[w*INDEX_W+:INDEX_W] <= write_gen;
          end
        end
      end

      assign valid_rows[bucket*WAYS+:WAYS] = valid_reg;
      assign gen_rows[bucket*ROW_W+:ROW_W] = gen_reg;
    end
  endgenerate

  // Entries leave only by a clear
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      empty_reg <= 1'b1;
    end else if (|added) begin
      empty_reg <= 1'b0;
    end
  end

  assign probe_hit = probe_valid & (stored | repeated);
  assign probe_added = added;
  assign probe_retry = blocked;
  assign probe_full = probe_valid & {PROBES{probe_insert}} & ~stored & ~repeated & both_full;
  assign empty = empty_reg;

endmodule
