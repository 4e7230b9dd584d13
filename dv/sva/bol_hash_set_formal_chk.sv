// Hash set contents checker

module bol_hash_set_formal_chk #(
    parameter integer PROBES  = 8,
    parameter integer INDEX_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic probe_insert,
    input logic probe_ready,
    input logic [PROBES-1:0] probe_valid,
    input logic [PROBES*10-1:0] probe_gen,
    input logic result_room,
    input logic [PROBES-1:0] result_lanes,
    input logic result_full,
    input logic busy,
    input logic stage_valid,
    input logic stage_insert,
    input logic [PROBES-1:0] stage_lanes,
    input logic [PROBES*10-1:0] stage_gen,
    input logic [PROBES*6-1:0] stage_first,
    input logic [PROBES*6-1:0] stage_second,
    input logic [64*4-1:0] valid_rows,
    input logic [64*4*INDEX_W-1:0] gen_rows,
    input logic [64*4-1:0] write_ways,
    input logic [PROBES*6-1:0] probe_first,
    input logic [PROBES*6-1:0] probe_second,
    input logic [PROBES*4-1:0] stage_first_valid,
    input logic [PROBES*4-1:0] stage_second_valid,
    input logic [PROBES*4*INDEX_W-1:0] stage_first_gens,
    input logic [PROBES*4*INDEX_W-1:0] stage_second_gens,
    input logic [PROBES*4-1:0] merged_first_valid,
    input logic [PROBES*4-1:0] merged_second_valid,
    input logic [PROBES*4*INDEX_W-1:0] merged_first_gens,
    input logic [PROBES*4*INDEX_W-1:0] merged_second_gens,
    input logic [4*PROBES*(PROBES-1)/2-1:0] stage_pair_same,
    input logic [PROBES-1:0] forward_valid,
    input logic [PROBES*6-1:0] target,
    input logic [PROBES*4-1:0] forward_way,
    input logic [PROBES*INDEX_W-1:0] forward_gen,
    input logic [PROBES*PROBES-1:0] forward_first_hit,
    input logic [PROBES*PROBES-1:0] forward_second_hit,
    input logic [PROBES*PROBES-1:0] forward_same,
    input logic [PROBES*4-1:0] forward_first_ways,
    input logic [PROBES*4-1:0] forward_second_ways
);

  // Hold the checks off until reset has been seen
  // The block's resets pass through registers, which hold arbitrary values
  // before the first clock edges.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int GenW = 10;
  localparam int Gens = 1 << INDEX_W;
  localparam int Ways = 4;
  localparam int Entries = 64 * Ways;

  // Reference contents: what inserts queued since the clear
  logic [Gens-1:0] queued;
  logic [Gens-1:0] owed;
  logic full_seen;
  logic [Gens-1:0] queued_now;
  logic [Gens-1:0] vector_gens;
  wire fire = stage_valid && result_room;

  always_comb begin
    queued_now  = '0;
    vector_gens = '0;
    for (int p = 0; p < PROBES; p++) begin
      if (result_lanes[p] && stage_insert) begin
        queued_now[stage_gen[p*GenW+:INDEX_W]] = 1'b1;
      end
      if (probe_valid[p]) begin
        vector_gens[probe_gen[p*GenW+:INDEX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queued <= '0;
      owed <= '0;
      full_seen <= 1'b0;
    end else begin
      queued <= queued | queued_now;
      if (probe_ready && probe_insert && |probe_valid) begin
        owed <= owed | vector_gens;
      end
      if (result_full) begin
        full_seen <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < PROBES; p++) begin : g_lane
    wire [INDEX_W-1:0] gen = stage_gen[p*GenW+:INDEX_W];

    // Queued once per clear
    a_queued_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        result_lanes[p] && stage_insert |-> !queued[gen])
    else $error("%m: generator %0d queued twice since the clear", gen);

    for (genvar q = 0; q < p; q++) begin : g_earlier
      a_one_lane_per_gen :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          result_lanes[p] && result_lanes[q] && stage_insert |-> stage_gen[q*GenW+:INDEX_W] != gen)
      else $error("%m: generator %0d queued by lanes %0d and %0d", gen, q, p);
    end

    // A lookup returns exactly the lanes not in the set
    a_lookup_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fire && !stage_insert && stage_lanes[p] |-> result_lanes[p] == !queued[gen])
    else $error("%m: lookup of generator %0d answered against the set", gen);
  end

  // Nothing lost before a fill
  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || clear)
      !busy && !full_seen |-> (owed & ~queued) == '0)
  else $error("%m: an inserted generator was never queued");

  // A fill is reported only when both buckets of a new lane are full
  logic full_real;

  always_comb begin
    full_real = 1'b0;
    for (int p = 0; p < PROBES; p++) begin
      if (stage_lanes[p] && !queued[stage_gen[p*GenW+:INDEX_W]] &&
          &valid_rows[stage_first[p*6+:6]*Ways+:Ways] &&
          &valid_rows[stage_second[p*6+:6]*Ways+:Ways]) begin
        full_real = 1'b1;
      end
    end
  end

  a_full_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) result_full |-> stage_insert && full_real)
  else $error("%m: set reported full with room in a bucket");

  // Every entry is a queued generator, one entry per queued generator
  logic [Entries-1:0] entry_queued;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_queued[entry] = !valid_rows[entry] || queued[gen_rows[entry*INDEX_W+:INDEX_W]];
    end
  end

  a_entries_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &entry_queued)
  else $error("%m: the set holds a generator that was never queued");

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(valid_rows) == $countones(queued))
  else
    $error("%m: %0d entries for %0d queued generators", $countones(valid_rows), $countones(queued));

  // Entries are the queued generators, one entry each
  logic [Gens-1:0] held;
  logic distinct;
  logic [Gens-1:0] pending;

  always_comb begin
    held = '0;
    distinct = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_rows[entry]) begin
        distinct = distinct && !held[gen_rows[entry*INDEX_W+:INDEX_W]];
        held[gen_rows[entry*INDEX_W+:INDEX_W]] = 1'b1;
      end
    end
    pending = '0;
    for (int p = 0; p < PROBES; p++) begin
      if (stage_valid && stage_insert && stage_lanes[p]) begin
        pending[stage_gen[p*GenW+:INDEX_W]] = 1'b1;
      end
    end
  end

  a_rows_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) distinct && held == queued)
  else $error("%m: the entries are not the queued generators, one each");

  // Inserted generators not yet queued are in the grant stage
  a_owed_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !full_seen |-> (owed & ~queued & ~pending) == '0 && (pending & ~owed) == '0)
  else $error("%m: an inserted generator is neither queued nor in the grant stage");

  // Buckets each generator was probed with since the clear
  logic [5:0] home_first[Gens];
  logic [5:0] home_second[Gens];
  logic [Gens-1:0] homed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      homed <= '0;
    end else if (probe_ready) begin
      for (int p = 0; p < PROBES; p++) begin
        if (probe_valid[p]) begin
          homed[probe_gen[p*GenW+:INDEX_W]] <= 1'b1;
          home_first[probe_gen[p*GenW+:INDEX_W]] <= probe_first[p*6+:6];
          home_second[probe_gen[p*GenW+:INDEX_W]] <= probe_second[p*6+:6];
        end
      end
    end
  end

  for (genvar p = 0; p < PROBES; p++) begin : g_fixed_home
    wire [INDEX_W-1:0] probe_index = probe_gen[p*GenW+:INDEX_W];

    // The proof holds each generator's buckets fixed, and so must the walk
    a_fixed_home :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || clear)
        probe_valid[p] && homed[probe_index] |->
        probe_first[p*6+:6] == home_first[probe_index] &&
        probe_second[p*6+:6] == home_second[probe_index])
    else $error("%m: generator %0d probed with other buckets", probe_index);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_home
    wire [INDEX_W-1:0] gen = gen_rows[entry*INDEX_W+:INDEX_W];

    a_home_bucket :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        valid_rows[entry] |-> homed[gen] &&
        (home_first[gen] == entry / Ways || home_second[gen] == entry / Ways))
    else $error("%m: generator %0d stored outside its buckets", gen);
  end

  // Buckets of the forwarded writes, kept from the grant's choice
  logic [PROBES*6-1:0] forward_bucket;

  always_ff @(posedge clk) begin
    forward_bucket <= target;
  end

  // Forwarded writes are in the rows, one per bucket
  for (genvar q = 0; q < PROBES; q++) begin : g_forward
    wire [5:0] bucket = forward_bucket[q*6+:6];
    wire [Ways-1:0] way = forward_way[q*Ways+:Ways];
    logic gen_match;

    always_comb begin
      gen_match = 1'b1;
      for (int w = 0; w < Ways; w++) begin
        if (way[w] && gen_rows[(bucket*Ways+w)*INDEX_W+:INDEX_W] != forward_gen[q*INDEX_W+:INDEX_W]) begin
          gen_match = 1'b0;
        end
      end
      for (int r = 0; r < q; r++) begin
        if (forward_valid[r] && forward_bucket[r*6+:6] == bucket) begin
          gen_match = 1'b0;
        end
      end
    end

    a_forward_in_rows :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) forward_valid[q] |-> $onehot(
        way
    ) && (valid_rows[bucket*Ways+:Ways] & way) == way && gen_match)
    else $error("%m: forwarded write %0d is not in the rows", q);

    // The registered hits are the compares of the write's bucket with the stage's
    for (genvar p = 0; p < PROBES; p++) begin : g_hit
      a_forward_hit :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          forward_first_hit[p*PROBES+q] == (forward_valid[q] && bucket == stage_first[p*6+:6]) &&
          forward_second_hit[p*PROBES+q] == (forward_valid[q] && bucket == stage_second[p*6+:6]))
      else $error("%m: forwarded write %0d is matched wrongly with the buckets of lane %0d", q, p);
    end
  end

  // The registered generator matches are the compares of each write with the stage's lanes
  for (genvar q = 0; q < PROBES; q++) begin : g_forward_same
    for (genvar p = 0; p < PROBES; p++) begin : g_lane
      a_forward_same :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          forward_valid[q] |->
          forward_same[p*PROBES+q] == (forward_gen[q*INDEX_W+:INDEX_W] == stage_gen[p*GenW+:INDEX_W]))
      else $error("%m: forwarded write %0d is matched wrongly with the generator of lane %0d", q, p);
    end
  end

  // The registered ways of each stage row are those of its hits
  for (genvar p = 0; p < PROBES; p++) begin : g_forward_ways
    logic [Ways-1:0] first_ways;
    logic [Ways-1:0] second_ways;

    always_comb begin
      first_ways  = '0;
      second_ways = '0;
      for (int q = 0; q < PROBES; q++) begin
        first_ways  = first_ways | ({Ways{forward_first_hit[p*PROBES+q]}} & forward_way[q*Ways+:Ways]);
        second_ways = second_ways | ({Ways{forward_second_hit[p*PROBES+q]}} & forward_way[q*Ways+:Ways]);
      end
    end

    a_forward_ways :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        forward_first_ways[p*Ways+:Ways] == first_ways &&
        forward_second_ways[p*Ways+:Ways] == second_ways)
    else $error("%m: forwarded ways of lane %0d do not match its hits", p);
  end

  // The stage's rows, merged with the forwarded writes, are the set's rows
  for (genvar p = 0; p < PROBES; p++) begin : g_stage
    wire [5:0] first = stage_first[p*6+:6];
    wire [5:0] second = stage_second[p*6+:6];
    logic view_match;

    always_comb begin
      view_match = merged_first_valid[p*Ways+:Ways] == valid_rows[first*Ways+:Ways] &&
          merged_second_valid[p*Ways+:Ways] == valid_rows[second*Ways+:Ways];
      for (int w = 0; w < Ways; w++) begin
        if (stage_first_valid[p*Ways+w] && stage_first_gens[(p*Ways+w)*INDEX_W+:INDEX_W] !=
            gen_rows[(first*Ways+w)*INDEX_W+:INDEX_W]) begin
          view_match = 1'b0;
        end
        if (stage_second_valid[p*Ways+w] && stage_second_gens[(p*Ways+w)*INDEX_W+:INDEX_W] !=
            gen_rows[(second*Ways+w)*INDEX_W+:INDEX_W]) begin
          view_match = 1'b0;
        end
        if (merged_first_valid[p*Ways+w] && merged_first_gens[(p*Ways+w)*INDEX_W+:INDEX_W] !=
            gen_rows[(first*Ways+w)*INDEX_W+:INDEX_W]) begin
          view_match = 1'b0;
        end
        if (merged_second_valid[p*Ways+w] && merged_second_gens[(p*Ways+w)*INDEX_W+:INDEX_W] !=
            gen_rows[(second*Ways+w)*INDEX_W+:INDEX_W]) begin
          view_match = 1'b0;
        end
      end
      for (int q = 0; q < p; q++) begin
        if (stage_pair_same[4*(p*(p-1)/2+q)+:4] != {
                second == stage_second[q*6+:6],
                second == stage_first[q*6+:6],
                first == stage_second[q*6+:6],
                first == stage_first[q*6+:6]
            }) begin
          view_match = 1'b0;
        end
      end
    end

    a_stage_view :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_valid |-> view_match)
    else $error("%m: lane %0d of the grant stage sees rows the set does not hold", p);
  end

  // Writes go to free ways, at most one per bucket, so no bucket takes a fifth
  for (genvar bucket = 0; bucket < 64; bucket++) begin : g_bucket
    a_free_way :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (write_ways[bucket*Ways+:Ways] & valid_rows[bucket*Ways+:Ways]) == '0 &&
        $countones(
        write_ways[bucket*Ways+:Ways]
    ) <= 1)
    else $error("%m: bucket %0d written on a taken way or twice", bucket);

    a_rows_in_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (valid_rows[bucket*Ways+:Ways] & (valid_rows[bucket*Ways+:Ways] + 1'b1)) == '0)
    else $error("%m: bucket %0d does not fill from way 0 up", bucket);
  end

endmodule

bind bol_hash_set bol_hash_set_formal_chk #(
    .PROBES (PROBES),
    .INDEX_W(INDEX_W)
) u_hash_set_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .probe_insert(probe_insert),
    .probe_ready(probe_ready),
    .probe_valid(probe_valid),
    .probe_gen(probe_gen),
    .result_room(result_room),
    .result_lanes(result_lanes),
    .result_full(result_full),
    .busy(busy),
    .stage_valid(stage_valid_reg),
    .stage_insert(stage_insert_reg),
    .stage_lanes(stage_lanes_reg),
    .stage_gen(stage_gen_reg),
    .stage_first(stage_first_reg),
    .stage_second(stage_second_reg),
    .valid_rows(valid_rows),
    .gen_rows(gen_rows),
    .write_ways(write_ways),
    .probe_first(probe_first),
    .probe_second(probe_second),
    .stage_first_valid(stage_first_valid),
    .stage_second_valid(stage_second_valid),
    .stage_first_gens(stage_first_gens),
    .stage_second_gens(stage_second_gens),
    .merged_first_valid(merged_first_valid),
    .merged_second_valid(merged_second_valid),
    .merged_first_gens(merged_first_gens),
    .merged_second_gens(merged_second_gens),
    .stage_pair_same(stage_pair_same),
    .forward_valid(forward_valid_reg),
    .target(target),
    .forward_way(forward_way_reg),
    .forward_gen(forward_gen_reg),
    .forward_first_hit(forward_first_hit_reg),
    .forward_second_hit(forward_second_hit_reg),
    .forward_same(forward_same),
    .forward_first_ways(forward_first_ways),
    .forward_second_ways(forward_second_ways)
);
