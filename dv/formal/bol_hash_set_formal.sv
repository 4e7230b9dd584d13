// Hash set proof harness

module bol_hash_set_formal #(
    parameter integer PROBES  = 2,
    parameter integer INDEX_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic probe_insert,
    input logic [PROBES-1:0] probe_valid,
    input logic [PROBES*10-1:0] probe_gen,
    input logic result_room,
    input logic [(1<<INDEX_W)*2-1:0] first_choice,
    input logic [(1<<INDEX_W)*2-1:0] second_choice,
    input logic [INDEX_W-1:0] watched_choice
);

  localparam integer GenW = 10;
  localparam integer Gens = 1 << INDEX_W;
  localparam integer Buckets = 64;
  localparam integer Ways = 4;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Candidate buckets, any fixed pair per generator
  // The buckets are free constants among the first four rather than the
  // walk's hashes, so the set fills with few generators. Four buckets give
  // every pattern of equal and distinct buckets among the probes of a
  // grant, and keep the reads small enough to solve.
  logic [Gens*2-1:0] first_bucket;
  logic [Gens*2-1:0] second_bucket;
  logic [Gens*2-1:0] first_bucket_reg;
  logic [Gens*2-1:0] second_bucket_reg;

  assign first_bucket  = first_cycle ? first_choice : first_bucket_reg;
  assign second_bucket = first_cycle ? second_choice : second_bucket_reg;

  always_ff @(posedge clk) begin
    first_bucket_reg  <= first_bucket;
    second_bucket_reg <= second_bucket;
  end

  // Present the generators of the build only
  logic [PROBES*6-1:0] probe_first;
  logic [PROBES*6-1:0] probe_second;

  always_comb begin
    for (int p = 0; p < PROBES; p++) begin
      assume (probe_gen[p*GenW+INDEX_W+:GenW-INDEX_W] == '0);
      probe_first[p*6+:6]  = {4'd0, first_bucket[probe_gen[p*GenW+:INDEX_W]*2+:2]};
      probe_second[p*6+:6] = {4'd0, second_bucket[probe_gen[p*GenW+:INDEX_W]*2+:2]};
    end
  end

  logic probe_ready;
  logic [PROBES-1:0] result_lanes;
  logic [PROBES*GenW-1:0] result_gen;
  logic result_full;
  logic busy;
  logic empty;

  bol_hash_set #(
      .PROBES (PROBES),
      .INDEX_W(INDEX_W)
  ) u_set (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .probe_insert(probe_insert),
      .probe_valid (probe_valid),
      .probe_gen   (probe_gen),
      .probe_first (probe_first),
      .probe_second(probe_second),
      .probe_ready (probe_ready),
      .result_room (result_room),
      .result_lanes(result_lanes),
      .result_gen  (result_gen),
      .result_full (result_full),
      .busy        (busy),
      .empty       (empty)
  );

  // Reference contents: the generators queued by inserts since the clear
  logic [Gens-1:0] queued;
  logic [Gens-1:0] owed;
  logic full_seen;
  logic [Gens-1:0] queued_now;
  logic twice_now;
  logic [Gens-1:0] vector_gens;
  wire load = probe_ready && |probe_valid;
  wire stage_insert = u_set.stage_insert_reg;

  always_comb begin
    queued_now  = '0;
    twice_now   = 1'b0;
    vector_gens = '0;
    for (int p = 0; p < PROBES; p++) begin
      if (result_lanes[p] && stage_insert) begin
        if (queued_now[result_gen[p*GenW+:INDEX_W]]) begin
          twice_now = 1'b1;
        end
        queued_now[result_gen[p*GenW+:INDEX_W]] = 1'b1;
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
      if (load && probe_insert) begin
        owed <= owed | vector_gens;
      end
      if (result_full) begin
        full_seen <= 1'b1;
      end
    end
  end

  // Generator watched by the proof, any one
  // Fixed values are taken from free inputs in the first cycle and held in
  // flops with a mux. A flop that only holds itself would be optimised
  // into an unknown that takes a new value at every use.
  logic [INDEX_W-1:0] watched;
  logic [INDEX_W-1:0] watched_reg;
  logic [8:0] watched_copies;
  wire [Buckets*Ways-1:0] rows_valid = u_set.valid_rows;
  wire [Buckets*Ways*INDEX_W-1:0] rows_gen = u_set.gen_rows;

  assign watched = first_cycle ? watched_choice : watched_reg;

  always_ff @(posedge clk) begin
    watched_reg <= watched;
  end

  always_comb begin
    watched_copies = '0;
    for (int way = 0; way < Buckets * Ways; way++) begin
      if (rows_valid[way] && rows_gen[way*INDEX_W+:INDEX_W] == watched) begin
        watched_copies = watched_copies + 1'b1;
      end
    end
  end

  // Set contents, queue once, lookups and fills
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      stored_once : assert (watched_copies == {8'd0, queued[watched]});
      queued_once : assert (!twice_now && (queued_now & queued) == '0);
      for (int p = 0; p < PROBES; p++) begin
        if (result_lanes[p]) begin
          assert (u_set.stage_valid_reg && u_set.stage_lanes_reg[p]);
        end
        if (u_set.stage_valid_reg && result_room && !stage_insert && u_set.stage_lanes_reg[p]) begin
          assert (result_lanes[p] == !queued[u_set.stage_gen_reg[p*GenW+:INDEX_W]]);
        end
      end
      if (result_full) begin
        full_only_insert : assert (stage_insert);
      end
      if (!busy && !full_seen && !clear) begin
        nothing_lost : assert ((owed & ~queued) == '0);
      end
      if (!full_seen) begin
        queued_owed : assert ((queued & ~owed) == '0);
      end
      empty_matches : assert (empty == (queued == '0));
    end
  end

  // Writes go to free ways, one per bucket per cycle, and rows fill from way 0 up
  for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_bucket
    wire [Ways-1:0] write_way = u_set.write_ways[bucket*Ways+:Ways];
    wire [Ways-1:0] valid_way = u_set.valid_rows[bucket*Ways+:Ways];

    always_ff @(posedge clk) begin
      if (rst_n && !first_cycle) begin
        assert ((write_way & valid_way) == '0 && $countones(write_way) <= 1);
        rows_in_order : assert ((valid_way & (valid_way + 1'b1)) == '0);
      end
    end
  end

  // A fill is reported only when both buckets of a new lane are full
  logic full_real;

  always_comb begin
    full_real = 1'b0;
    for (int p = 0; p < PROBES; p++) begin
      if (u_set.stage_lanes_reg[p] &&
          !queued[u_set.stage_gen_reg[p*GenW+:INDEX_W]] &&
          &u_set.valid_rows[u_set.stage_first_reg[p*6+:6]*Ways+:Ways] &&
          &u_set.valid_rows[u_set.stage_second_reg[p*6+:6]*Ways+:Ways]) begin
        full_real = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle && result_full) begin
      full_when_full : assert (full_real);
    end
  end

  // Strengthening invariants for induction
  // Every entry is a distinct queued generator in one of its own buckets,
  // every forwarded write is in the rows, and the stage's rows merged with
  // the forwarded writes are the rows of the stage's buckets.
  localparam integer UsedBuckets = 4;
  logic [Gens-1:0] held;
  logic distinct;
  logic [Gens-1:0] pending;
  wire [PROBES*6-1:0] stage_first = u_set.stage_first_reg;
  wire [PROBES*6-1:0] stage_second = u_set.stage_second_reg;
  wire [PROBES*GenW-1:0] stage_gen = u_set.stage_gen_reg;
  wire [PROBES-1:0] forward_valid = u_set.forward_valid_reg;
  wire [PROBES*PROBES-1:0] forward_first_hit = u_set.forward_first_hit_reg;
  wire [PROBES*PROBES-1:0] forward_second_hit = u_set.forward_second_hit_reg;
  logic [PROBES*6-1:0] forward_bucket;

  // Keep the bucket of each forwarded write, as the grant chose it
  always_ff @(posedge clk) begin
    forward_bucket <= u_set.target;
  end
  wire [PROBES*Ways-1:0] forward_way = u_set.forward_way_reg;
  wire [PROBES*INDEX_W-1:0] forward_gen = u_set.forward_gen_reg;

  always_comb begin
    held = '0;
    distinct = 1'b1;
    for (int way = 0; way < Buckets * Ways; way++) begin
      if (rows_valid[way]) begin
        if (held[rows_gen[way*INDEX_W+:INDEX_W]]) begin
          distinct = 1'b0;
        end
        held[rows_gen[way*INDEX_W+:INDEX_W]] = 1'b1;
      end
    end
    pending = '0;
    for (int p = 0; p < PROBES; p++) begin
      if (u_set.stage_valid_reg && stage_insert && u_set.stage_lanes_reg[p]) begin
        pending[stage_gen[p*GenW+:INDEX_W]] = 1'b1;
      end
    end
  end

  // Rows hold the reference contents, each entry in a home bucket
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      rows_match : assert (distinct && held == queued);
      if (!full_seen) begin
        owed_pending : assert ((owed & ~queued & ~pending) == '0);
        pending_owed : assert ((pending & ~owed) == '0);
      end
    end
  end

  for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_home
    for (genvar way = 0; way < Ways; way++) begin : g_way
      wire [INDEX_W-1:0] gen = rows_gen[(bucket*Ways+way)*INDEX_W+:INDEX_W];

      always_ff @(posedge clk) begin
        if (rst_n && !first_cycle && rows_valid[bucket*Ways+way]) begin
          assert (bucket < UsedBuckets && (first_bucket[gen*2+:2] == bucket ||
                                     second_bucket[gen*2+:2] == bucket));
        end
      end
    end
  end

  // Forwarded writes are in the rows, one per bucket
  for (genvar q = 0; q < PROBES; q++) begin : g_forward
    wire [5:0] bucket = forward_bucket[q*6+:6];
    wire [Ways-1:0] way = forward_way[q*Ways+:Ways];

    always_ff @(posedge clk) begin
      if (rst_n && !first_cycle && forward_valid[q]) begin
        assert ($countones(way) == 1 && (rows_valid[bucket*Ways+:Ways] & way) == way);
        for (int w = 0; w < Ways; w++) begin
          if (way[w]) begin
            assert (rows_gen[(bucket*Ways+w)*INDEX_W+:INDEX_W] == forward_gen[q*INDEX_W+:INDEX_W]);
          end
        end
        for (int r = 0; r < q; r++) begin
          if (forward_valid[r]) begin
            assert (forward_bucket[r*6+:6] != bucket);
          end
        end
      end
    end

    // The registered hits are the compares of the write's bucket with the stage's
    for (genvar p = 0; p < PROBES; p++) begin : g_hit
      always_ff @(posedge clk) begin
        if (rst_n && !first_cycle) begin
          assert (forward_first_hit[p*PROBES+q] == (forward_valid[q] && bucket == stage_first[p*6+:6]));
          assert (forward_second_hit[p*PROBES+q] == (forward_valid[q] && bucket == stage_second[p*6+:6]));
        end
      end
    end

    // The registered generator matches are the compares of the write's generator with the stage's
    for (genvar p = 0; p < PROBES; p++) begin : g_same
      always_ff @(posedge clk) begin
        if (rst_n && !first_cycle && forward_valid[q]) begin
          assert (u_set.forward_same[p*PROBES+q] ==
                  (forward_gen[q*INDEX_W+:INDEX_W] == stage_gen[p*GenW+:INDEX_W]));
        end
      end
    end
  end

  // The stage's lanes carry their own buckets and see the rows
  for (genvar p = 0; p < PROBES; p++) begin : g_stage
    wire [INDEX_W-1:0] gen = stage_gen[p*GenW+:INDEX_W];
    wire [5:0] first = stage_first[p*6+:6];
    wire [5:0] second = stage_second[p*6+:6];

    always_ff @(posedge clk) begin
      if (rst_n && !first_cycle && u_set.stage_valid_reg) begin
        assert (stage_gen[p*GenW+INDEX_W+:GenW-INDEX_W] == '0);
        assert (first == {4'd0, first_bucket[gen*2+:2]} && second == {4'd0, second_bucket[gen*2+:2]});
        assert (u_set.merged_first_valid[p*Ways+:Ways] == rows_valid[first*Ways+:Ways]);
        assert (u_set.merged_second_valid[p*Ways+:Ways] == rows_valid[second*Ways+:Ways]);
        for (int w = 0; w < Ways; w++) begin
          if (u_set.stage_first_valid[p*Ways+w]) begin
            assert (u_set.stage_first_gens[(p*Ways+w)*INDEX_W+:INDEX_W] ==
                    rows_gen[(first*Ways+w)*INDEX_W+:INDEX_W]);
          end
          if (u_set.stage_second_valid[p*Ways+w]) begin
            assert (u_set.stage_second_gens[(p*Ways+w)*INDEX_W+:INDEX_W] ==
                    rows_gen[(second*Ways+w)*INDEX_W+:INDEX_W]);
          end
          if (u_set.merged_first_valid[p*Ways+w]) begin
            assert (u_set.merged_first_gens[(p*Ways+w)*INDEX_W+:INDEX_W] ==
                    rows_gen[(first*Ways+w)*INDEX_W+:INDEX_W]);
          end
          if (u_set.merged_second_valid[p*Ways+w]) begin
            assert (u_set.merged_second_gens[(p*Ways+w)*INDEX_W+:INDEX_W] ==
                    rows_gen[(second*Ways+w)*INDEX_W+:INDEX_W]);
          end
        end
        for (int q = 0; q < p; q++) begin
          assert (u_set.stage_pair_same[4*(p*(p-1)/2+q)+:4] == {
                  second == stage_second[q*6+:6], second == stage_first[q*6+:6],
                  first == stage_second[q*6+:6], first == stage_first[q*6+:6]});
        end
      end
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

    always_ff @(posedge clk) begin
      if (rst_n && !first_cycle) begin
        assert (u_set.forward_first_ways[p*Ways+:Ways] == first_ways);
        assert (u_set.forward_second_ways[p*Ways+:Ways] == second_ways);
      end
    end
  end

  // Reach a fill, a replay and a lookup
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      set_fills : cover (result_full);
      lane_replayed : cover (u_set.replay);
      lookup_answers : cover (|result_lanes && !stage_insert);
    end
  end

endmodule
