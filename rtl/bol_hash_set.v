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
    probe_ready,
    result_room,
    result_lanes,
    result_gen,
    result_full,
    busy,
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
  localparam integer ROW_W = WAYS * INDEX_W;
  localparam integer PAIRS = PROBES * (PROBES - 1) / 2;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire probe_insert;
  input wire [PROBES-1:0] probe_valid;
  input wire [PROBES*BOL_GEN_W-1:0] probe_gen;
  input wire [PROBES*BUCKET_W-1:0] probe_first;
  input wire [PROBES*BUCKET_W-1:0] probe_second;
  output wire probe_ready;
  input wire result_room;
  output wire [PROBES-1:0] result_lanes;
  output wire [PROBES*BOL_GEN_W-1:0] result_gen;
  output wire result_full;
  output wire busy;
  output wire empty;

  // Entry store, one row of ways per bucket
  wire [BUCKETS*WAYS-1:0] valid_rows;
  wire [BUCKETS*ROW_W-1:0] gen_rows;
  // Ways written this cycle, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUCKETS*WAYS-1:0] write_ways;
  /* verilator lint_on UNUSEDSIGNAL */
  reg empty_reg;

  // Lowest free way, one-hot
  // A row fills from way 0 up and empties only by a clear, so its valid
  // bits are a thermometer code. The free way and the emptier of two rows
  // are then found by masks rather than by an increment and counts.
  function [WAYS-1:0] free_way;
    input [WAYS-1:0] ways;
    begin
      free_way = ~ways & {ways[WAYS-2:0], 1'b1};
    end
  endfunction

  // Read both candidate rows of every probe as AND-OR selects
  reg [ PROBES*WAYS-1:0] read_first_valid;
  reg [ PROBES*WAYS-1:0] read_second_valid;
  reg [PROBES*ROW_W-1:0] read_first_gens;
  reg [PROBES*ROW_W-1:0] read_second_gens;

  always @(*) begin : p_read
    integer p;
    integer b;
    reg [BUCKET_W-1:0] first;
    reg [BUCKET_W-1:0] second;
    read_first_valid  = {PROBES * WAYS{1'b0}};
    read_second_valid = {PROBES * WAYS{1'b0}};
    read_first_gens   = {PROBES * ROW_W{1'b0}};
    read_second_gens  = {PROBES * ROW_W{1'b0}};
    for (p = 0; p < PROBES; p = p + 1) begin
      first  = probe_first[p*BUCKET_W+:BUCKET_W];
      second = probe_second[p*BUCKET_W+:BUCKET_W];
      for (b = 0; b < BUCKETS; b = b + 1) begin
        read_first_valid[p*WAYS+:WAYS] = read_first_valid[p*WAYS+:WAYS] |
            ({WAYS{first == b[BUCKET_W-1:0]}} & valid_rows[b*WAYS+:WAYS]);
        read_second_valid[p*WAYS+:WAYS] = read_second_valid[p*WAYS+:WAYS] |
            ({WAYS{second == b[BUCKET_W-1:0]}} & valid_rows[b*WAYS+:WAYS]);
        read_first_gens[p*ROW_W+:ROW_W] = read_first_gens[p*ROW_W+:ROW_W] |
            ({ROW_W{first == b[BUCKET_W-1:0]}} & gen_rows[b*ROW_W+:ROW_W]);
        read_second_gens[p*ROW_W+:ROW_W] = read_second_gens[p*ROW_W+:ROW_W] |
            ({ROW_W{second == b[BUCKET_W-1:0]}} & gen_rows[b*ROW_W+:ROW_W]);
      end
    end
  end

  // Grant stage: the probe vector with both rows of every lane
  // A lane's rows are held twice, as read for the probe vector and as kept
  // from the last cycle, and a flop per lane picks one. The grant settles
  // late, so it drives that flop, the lane's generator and buckets and its
  // forward hits rather than every row bit.
  reg stage_valid_reg;
  reg stage_insert_reg;
  reg [PROBES-1:0] stage_lanes_reg;
  reg [PROBES*BOL_GEN_W-1:0] stage_gen_reg;
  reg [PROBES*BUCKET_W-1:0] stage_first_reg;
  reg [PROBES*BUCKET_W-1:0] stage_second_reg;
  reg [PROBES-1:0] lane_kept_reg;
  // Copy of lane_kept_reg for the row picks alone. It takes their fan-out
  // off the flop that selects the lookup and the write way, which missed
  // the clock in the full build.
  reg [PROBES-1:0] lane_pick_reg;
  // Copies of the stage buckets for the pair compares alone
  // The buckets also feed every forward compare, and with that fan-out the
  // pair compares at the head of the grant path missed the clock in the
  // full build. The keep stops synthesis from joining a copy and its
  // original.
  (* keep *) reg [PROBES*BUCKET_W-1:0] pair_first_reg;
  (* keep *) reg [PROBES*BUCKET_W-1:0] pair_second_reg;
  reg [PROBES*WAYS-1:0] taken_first_valid_reg;
  reg [PROBES*WAYS-1:0] taken_second_valid_reg;
  reg [PROBES*ROW_W-1:0] taken_first_gens_reg;
  reg [PROBES*ROW_W-1:0] taken_second_gens_reg;
  reg [PROBES*WAYS-1:0] kept_first_valid_reg;
  reg [PROBES*WAYS-1:0] kept_second_valid_reg;
  reg [PROBES*ROW_W-1:0] kept_first_gens_reg;
  reg [PROBES*ROW_W-1:0] kept_second_gens_reg;

  // Writes of the last grant, not yet in the rows of the stage
  // Which stage row each write lands in is kept as a hit matrix, bit
  // p * PROBES + q for the write of lane q and the row of lane p, and so is
  // which stage lane carries each write's generator. The generator matches
  // and the ways below are held twice, like the rows.
  reg [PROBES-1:0] forward_valid_reg;
  reg [PROBES*WAYS-1:0] forward_way_reg;
  reg [PROBES*INDEX_W-1:0] forward_gen_reg;
  reg [PROBES*PROBES-1:0] forward_first_hit_reg;
  reg [PROBES*PROBES-1:0] forward_second_hit_reg;
  reg [PROBES*PROBES-1:0] taken_same_reg;
  reg [PROBES*PROBES-1:0] kept_same_reg;
  // Ways that the forwarded writes fill in each stage row
  reg [PROBES*WAYS-1:0] taken_first_ways_reg;
  reg [PROBES*WAYS-1:0] taken_second_ways_reg;
  reg [PROBES*WAYS-1:0] kept_first_ways_reg;
  reg [PROBES*WAYS-1:0] kept_second_ways_reg;

  // Pick each lane's contents
  // These picks feed the merge and the kept rows alone. The lookup below
  // reads both row sets and picks its outcome late.
  reg [PROBES*WAYS-1:0] stage_first_valid;
  reg [PROBES*WAYS-1:0] stage_second_valid;
  reg [PROBES*ROW_W-1:0] stage_first_gens;
  reg [PROBES*ROW_W-1:0] stage_second_gens;
  // Generator matches of the picked rows, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROBES*PROBES-1:0] forward_same;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PROBES*WAYS-1:0] forward_first_ways;
  reg [PROBES*WAYS-1:0] forward_second_ways;

  always @(*) begin : p_stage_pick
    integer p;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (lane_pick_reg[p]) begin
        stage_first_valid[p*WAYS+:WAYS] = kept_first_valid_reg[p*WAYS+:WAYS];
        stage_second_valid[p*WAYS+:WAYS] = kept_second_valid_reg[p*WAYS+:WAYS];
        stage_first_gens[p*ROW_W+:ROW_W] = kept_first_gens_reg[p*ROW_W+:ROW_W];
        stage_second_gens[p*ROW_W+:ROW_W] = kept_second_gens_reg[p*ROW_W+:ROW_W];
        forward_same[p*PROBES+:PROBES] = kept_same_reg[p*PROBES+:PROBES];
        forward_first_ways[p*WAYS+:WAYS] = kept_first_ways_reg[p*WAYS+:WAYS];
        forward_second_ways[p*WAYS+:WAYS] = kept_second_ways_reg[p*WAYS+:WAYS];
      end else begin
        stage_first_valid[p*WAYS+:WAYS] = taken_first_valid_reg[p*WAYS+:WAYS];
        stage_second_valid[p*WAYS+:WAYS] = taken_second_valid_reg[p*WAYS+:WAYS];
        stage_first_gens[p*ROW_W+:ROW_W] = taken_first_gens_reg[p*ROW_W+:ROW_W];
        stage_second_gens[p*ROW_W+:ROW_W] = taken_second_gens_reg[p*ROW_W+:ROW_W];
        forward_same[p*PROBES+:PROBES] = taken_same_reg[p*PROBES+:PROBES];
        forward_first_ways[p*WAYS+:WAYS] = taken_first_ways_reg[p*WAYS+:WAYS];
        forward_second_ways[p*WAYS+:WAYS] = taken_second_ways_reg[p*WAYS+:WAYS];
      end
    end
  end

  // Merge the forwarded writes into the stage rows
  // A forwarded write only ever fills a way that the row shows free, so the
  // row's entry is replaced rather than combined.
  wire [ PROBES*WAYS-1:0] merged_first_valid = stage_first_valid | forward_first_ways;
  wire [ PROBES*WAYS-1:0] merged_second_valid = stage_second_valid | forward_second_ways;
  reg  [PROBES*ROW_W-1:0] merged_first_gens;
  reg  [PROBES*ROW_W-1:0] merged_second_gens;

  always @(*) begin : p_merge
    integer p;
    integer q;
    integer w;
    reg hit_first;
    reg hit_second;
    merged_first_gens  = stage_first_gens;
    merged_second_gens = stage_second_gens;
    for (p = 0; p < PROBES; p = p + 1) begin
      for (q = 0; q < PROBES; q = q + 1) begin
        hit_first  = forward_first_hit_reg[p*PROBES+q];
        hit_second = forward_second_hit_reg[p*PROBES+q];
        for (w = 0; w < WAYS; w = w + 1) begin
          if (hit_first && forward_way_reg[q*WAYS+w]) begin
            merged_first_gens[(p*WAYS+w)*INDEX_W+:INDEX_W] = forward_gen_reg[q*INDEX_W+:INDEX_W];
          end
          if (hit_second && forward_way_reg[q*WAYS+w]) begin
            merged_second_gens[(p*WAYS+w)*INDEX_W+:INDEX_W] = forward_gen_reg[q*INDEX_W+:INDEX_W];
          end
        end
      end
    end
  end

  // Compare the candidate buckets of each pair of lanes
  reg [4*PAIRS-1:0] stage_pair_same;

  always @(*) begin : p_pairs
    integer p;
    integer q;
    integer pair;
    reg [BUCKET_W-1:0] first;
    reg [BUCKET_W-1:0] second;
    reg [BUCKET_W-1:0] other_first;
    reg [BUCKET_W-1:0] other_second;
    stage_pair_same = {4 * PAIRS{1'b0}};
    for (p = 1; p < PROBES; p = p + 1) begin
      for (q = 0; q < p; q = q + 1) begin
        pair = p * (p - 1) / 2 + q;
        first = pair_first_reg[p*BUCKET_W+:BUCKET_W];
        second = pair_second_reg[p*BUCKET_W+:BUCKET_W];
        other_first = pair_first_reg[q*BUCKET_W+:BUCKET_W];
        other_second = pair_second_reg[q*BUCKET_W+:BUCKET_W];
        stage_pair_same[4*pair+0] = first == other_first;
        stage_pair_same[4*pair+1] = first == other_second;
        stage_pair_same[4*pair+2] = second == other_first;
        stage_pair_same[4*pair+3] = second == other_second;
      end
    end
  end

  // Look up and choose a bucket for every lane of the stage
  // A lane is stored when a row of the stage or a forwarded write holds its
  // generator. The forwarded writes are matched by generator alone, from
  // compares registered a cycle ahead, which keeps the merge off this path.
  // The taken and kept rows are looked up side by side and lane_kept_reg
  // picks the outcome, because as a select of every row bit it fanned out
  // widely at the head of the grant path.
  wire fire = stage_valid_reg && result_room;
  reg [PROBES-1:0] stored;
  reg [PROBES-1:0] repeated;
  reg [PROBES-1:0] both_full;
  reg [PROBES-1:0] take_second;
  reg [PROBES-1:0] wants;
  reg [PROBES-1:0] blocked;
  reg [PROBES*BUCKET_W-1:0] target;
  reg [PROBES*WAYS-1:0] target_way;

  // Find a generator in a lane's two rows and its forwarded writes
  function row_holds;
    input [INDEX_W-1:0] gen;
    input [WAYS-1:0] first_valid;
    input [ROW_W-1:0] first_gens;
    input [WAYS-1:0] second_valid;
    input [ROW_W-1:0] second_gens;
    input [PROBES-1:0] forward_match;
    integer w;
    begin
      row_holds = |forward_match;
      for (w = 0; w < WAYS; w = w + 1) begin
        if (first_valid[w] && first_gens[w*INDEX_W+:INDEX_W] == gen) begin
          row_holds = 1'b1;
        end
        if (second_valid[w] && second_gens[w*INDEX_W+:INDEX_W] == gen) begin
          row_holds = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin : p_lookup
    integer p;
    integer q;
    integer pair;
    reg [BOL_GEN_W-1:0] gen;
    reg stored_taken;
    reg stored_kept;
    reg [WAYS-1:0] taken_first;
    reg [WAYS-1:0] taken_second;
    reg [WAYS-1:0] kept_first;
    reg [WAYS-1:0] kept_second;
    reg take_second_taken;
    reg take_second_kept;
    reg [WAYS-1:0] way_taken;
    reg [WAYS-1:0] way_kept;
    reg [1:0] choice;
    reg [3:0] same;
    for (p = 0; p < PROBES; p = p + 1) begin
      gen = stage_gen_reg[p*BOL_GEN_W+:BOL_GEN_W];
      stored_taken = row_holds(
        gen[INDEX_W-1:0],
        taken_first_valid_reg[p*WAYS+:WAYS],
        taken_first_gens_reg[p*ROW_W+:ROW_W],
        taken_second_valid_reg[p*WAYS+:WAYS],
        taken_second_gens_reg[p*ROW_W+:ROW_W],
        forward_valid_reg & taken_same_reg[p*PROBES+:PROBES]
      );
      stored_kept = row_holds(
        gen[INDEX_W-1:0],
        kept_first_valid_reg[p*WAYS+:WAYS],
        kept_first_gens_reg[p*ROW_W+:ROW_W],
        kept_second_valid_reg[p*WAYS+:WAYS],
        kept_second_gens_reg[p*ROW_W+:ROW_W],
        forward_valid_reg & kept_same_reg[p*PROBES+:PROBES]
      );
      stored[p] = lane_kept_reg[p] ? stored_kept : stored_taken;

      // Drop a copy of a generator that an earlier lane carries
      repeated[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        if (stage_lanes_reg[q] && stage_gen_reg[q*BOL_GEN_W+:BOL_GEN_W] == gen) begin
          repeated[p] = stage_insert_reg;
        end
      end

      // Take the emptier bucket, the first on a tie
      taken_first = taken_first_valid_reg[p*WAYS+:WAYS] | taken_first_ways_reg[p*WAYS+:WAYS];
      taken_second = taken_second_valid_reg[p*WAYS+:WAYS] | taken_second_ways_reg[p*WAYS+:WAYS];
      kept_first = kept_first_valid_reg[p*WAYS+:WAYS] | kept_first_ways_reg[p*WAYS+:WAYS];
      kept_second = kept_second_valid_reg[p*WAYS+:WAYS] | kept_second_ways_reg[p*WAYS+:WAYS];
      take_second_taken = |(taken_first & ~taken_second);
      take_second_kept = |(kept_first & ~kept_second);
      way_taken = free_way(take_second_taken ? taken_second : taken_first);
      way_kept = free_way(take_second_kept ? kept_second : kept_first);
      both_full[p] = lane_kept_reg[p] ? (&kept_first) && (&kept_second) :
          (&taken_first) && (&taken_second);
      take_second[p] = lane_kept_reg[p] ? take_second_kept : take_second_taken;
      target[p*BUCKET_W+:BUCKET_W] = take_second[p] ? stage_second_reg[p*BUCKET_W+:BUCKET_W] :
          stage_first_reg[p*BUCKET_W+:BUCKET_W];
      target_way[p*WAYS+:WAYS] = lane_kept_reg[p] ? way_kept : way_taken;
      wants[p] = stage_lanes_reg[p] && stage_insert_reg && !stored[p] && !repeated[p] && !both_full[p];
    end

    // Hold back a lane whose bucket an earlier lane fills in this grant
    // Comparing against every earlier request, granted or not, keeps the
    // grant out of a chain. The lowest request always proceeds.
    for (p = 1; p < PROBES; p = p + 1) begin
      blocked[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        pair   = p * (p - 1) / 2 + q;
        choice = {take_second[p], take_second[q]};
        same   = stage_pair_same[4*pair+:4];
        if (wants[q] && same[choice]) begin
          blocked[p] = wants[p];
        end
      end
    end
    blocked[0] = 1'b0;
  end

  wire [PROBES-1:0] added = wants & ~blocked & {PROBES{fire}};
  wire [PROBES-1:0] missing = stage_lanes_reg & ~stored;
  wire full_lane = |(stage_lanes_reg & ~stored & ~repeated & both_full);
  wire full = fire && stage_insert_reg && full_lane;
  wire replay = fire && !full && |blocked;

  // The next vector enters once this one has no lane left
  assign probe_ready = !stage_valid_reg || fire && !full && !(|blocked);
  wire load = probe_ready && |probe_valid;

  // Choose each lane's next contents
  // A lane keeps its contents only while the vector waits for room or
  // replays that lane, and takes the probe vector's lane otherwise. The
  // probe's valid bits and the fill are left out, because they only decide
  // whether the stage is valid next.
  wire [PROBES-1:0] lane_take = {PROBES{!stage_valid_reg}} | {PROBES{fire}} & ~blocked;

  // Advance the grant stage
  // A vector that waits keeps its merged rows, and its own writes of this
  // cycle come back through the forward registers.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid_reg <= 1'b0;
    end else if (load) begin
      stage_valid_reg <= 1'b1;
    end else if (!stage_valid_reg || fire && !replay) begin
      stage_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      stage_insert_reg <= probe_insert;
      stage_lanes_reg  <= probe_valid;
    end else if (replay) begin
      stage_lanes_reg <= blocked;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_kept_reg <= {PROBES{1'b0}};
      lane_pick_reg <= {PROBES{1'b0}};
    end else begin
      lane_kept_reg <= ~lane_take;
      lane_pick_reg <= ~lane_take;
    end
  end

  always @(posedge clk) begin : p_stage_take
    integer p;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (lane_take[p]) begin
        stage_gen_reg[p*BOL_GEN_W+:BOL_GEN_W]  <= probe_gen[p*BOL_GEN_W+:BOL_GEN_W];
        stage_first_reg[p*BUCKET_W+:BUCKET_W]  <= probe_first[p*BUCKET_W+:BUCKET_W];
        stage_second_reg[p*BUCKET_W+:BUCKET_W] <= probe_second[p*BUCKET_W+:BUCKET_W];
        pair_first_reg[p*BUCKET_W+:BUCKET_W]   <= probe_first[p*BUCKET_W+:BUCKET_W];
        pair_second_reg[p*BUCKET_W+:BUCKET_W]  <= probe_second[p*BUCKET_W+:BUCKET_W];
      end
    end
  end

  always @(posedge clk) begin
    taken_first_valid_reg <= read_first_valid;
    taken_second_valid_reg <= read_second_valid;
    taken_first_gens_reg <= read_first_gens;
    taken_second_gens_reg <= read_second_gens;
    kept_first_valid_reg <= merged_first_valid;
    kept_second_valid_reg <= merged_second_valid;
    kept_first_gens_reg <= merged_first_gens;
    kept_second_gens_reg <= merged_second_gens;
  end

  // Match this grant's writes with the rows of the next stage
  // Each lane of the next stage holds either its own buckets or the probe
  // vector's, and each write goes to one of its lane's two buckets. All
  // compares are made from early signals, the grant's bucket choice selects
  // among them, and the lane's choice picks the hits of one of the two.
  reg [PROBES*PROBES-1:0] taken_first_hit;
  reg [PROBES*PROBES-1:0] taken_second_hit;
  reg [PROBES*PROBES-1:0] kept_first_hit;
  reg [PROBES*PROBES-1:0] kept_second_hit;
  reg [  PROBES*WAYS-1:0] taken_first_ways;
  reg [  PROBES*WAYS-1:0] taken_second_ways;
  reg [  PROBES*WAYS-1:0] kept_first_ways;
  reg [  PROBES*WAYS-1:0] kept_second_ways;

  always @(*) begin : p_forward_hit
    integer p;
    integer q;
    reg [BUCKET_W-1:0] write_first;
    reg [BUCKET_W-1:0] write_second;
    reg [WAYS-1:0] way;
    taken_first_ways  = {PROBES * WAYS{1'b0}};
    taken_second_ways = {PROBES * WAYS{1'b0}};
    kept_first_ways   = {PROBES * WAYS{1'b0}};
    kept_second_ways  = {PROBES * WAYS{1'b0}};
    for (p = 0; p < PROBES; p = p + 1) begin
      for (q = 0; q < PROBES; q = q + 1) begin
        write_first = stage_first_reg[q*BUCKET_W+:BUCKET_W];
        write_second = stage_second_reg[q*BUCKET_W+:BUCKET_W];
        way = target_way[q*WAYS+:WAYS];
        taken_first_hit[p*PROBES+q] = added[q] && (take_second[q] ?
            probe_first[p*BUCKET_W+:BUCKET_W] == write_second :
            probe_first[p*BUCKET_W+:BUCKET_W] == write_first);
        taken_second_hit[p*PROBES+q] = added[q] && (take_second[q] ?
            probe_second[p*BUCKET_W+:BUCKET_W] == write_second :
            probe_second[p*BUCKET_W+:BUCKET_W] == write_first);
        kept_first_hit[p*PROBES+q] = added[q] && (take_second[q] ?
            stage_first_reg[p*BUCKET_W+:BUCKET_W] == write_second :
            stage_first_reg[p*BUCKET_W+:BUCKET_W] == write_first);
        kept_second_hit[p*PROBES+q] = added[q] && (take_second[q] ?
            stage_second_reg[p*BUCKET_W+:BUCKET_W] == write_second :
            stage_second_reg[p*BUCKET_W+:BUCKET_W] == write_first);
        taken_first_ways[p*WAYS+:WAYS] = taken_first_ways[p*WAYS+:WAYS] |
            ({WAYS{taken_first_hit[p*PROBES+q]}} & way);
        taken_second_ways[p*WAYS+:WAYS] = taken_second_ways[p*WAYS+:WAYS] |
            ({WAYS{taken_second_hit[p*PROBES+q]}} & way);
        kept_first_ways[p*WAYS+:WAYS] = kept_first_ways[p*WAYS+:WAYS] |
            ({WAYS{kept_first_hit[p*PROBES+q]}} & way);
        kept_second_ways[p*WAYS+:WAYS] = kept_second_ways[p*WAYS+:WAYS] |
            ({WAYS{kept_second_hit[p*PROBES+q]}} & way);
      end
    end
  end

  // Pick each stage row's hits by its lane's choice
  reg [PROBES*PROBES-1:0] forward_first_hit;
  reg [PROBES*PROBES-1:0] forward_second_hit;

  always @(*) begin : p_forward_pick
    integer p;
    for (p = 0; p < PROBES; p = p + 1) begin
      if (lane_take[p]) begin
        forward_first_hit[p*PROBES+:PROBES]  = taken_first_hit[p*PROBES+:PROBES];
        forward_second_hit[p*PROBES+:PROBES] = taken_second_hit[p*PROBES+:PROBES];
      end else begin
        forward_first_hit[p*PROBES+:PROBES]  = kept_first_hit[p*PROBES+:PROBES];
        forward_second_hit[p*PROBES+:PROBES] = kept_second_hit[p*PROBES+:PROBES];
      end
    end
  end

  // Match this grant's generators with those of the next stage
  // Both matches are registered and the lane's flop picks one, so the
  // lookup finds a forwarded generator without a compare of its own.
  reg [PROBES*PROBES-1:0] taken_same;
  reg [PROBES*PROBES-1:0] kept_same;

  always @(*) begin : p_forward_same
    integer p;
    integer q;
    reg [INDEX_W-1:0] write_gen;
    for (p = 0; p < PROBES; p = p + 1) begin
      for (q = 0; q < PROBES; q = q + 1) begin
        write_gen = stage_gen_reg[q*BOL_GEN_W+:INDEX_W];
        taken_same[p*PROBES+q] = probe_gen[p*BOL_GEN_W+:INDEX_W] == write_gen;
        kept_same[p*PROBES+q] = stage_gen_reg[p*BOL_GEN_W+:INDEX_W] == write_gen;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      forward_valid_reg <= {PROBES{1'b0}};
      forward_first_hit_reg <= {PROBES * PROBES{1'b0}};
      forward_second_hit_reg <= {PROBES * PROBES{1'b0}};
      taken_first_ways_reg <= {PROBES * WAYS{1'b0}};
      taken_second_ways_reg <= {PROBES * WAYS{1'b0}};
      kept_first_ways_reg <= {PROBES * WAYS{1'b0}};
      kept_second_ways_reg <= {PROBES * WAYS{1'b0}};
    end else begin
      forward_valid_reg <= added;
      forward_first_hit_reg <= forward_first_hit;
      forward_second_hit_reg <= forward_second_hit;
      taken_first_ways_reg <= taken_first_ways;
      taken_second_ways_reg <= taken_second_ways;
      kept_first_ways_reg <= kept_first_ways;
      kept_second_ways_reg <= kept_second_ways;
    end
  end

  always @(posedge clk) begin : p_forward
    integer p;
    for (p = 0; p < PROBES; p = p + 1) begin
      forward_gen_reg[p*INDEX_W+:INDEX_W] <= stage_gen_reg[p*BOL_GEN_W+:INDEX_W];
    end
    forward_way_reg <= target_way;
    taken_same_reg  <= taken_same;
    kept_same_reg   <= kept_same;
  end

  // Write the granted lanes, at most one per bucket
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
            write_gen = write_gen | stage_gen_reg[p*BOL_GEN_W+:INDEX_W];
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

      assign write_ways[bucket*WAYS+:WAYS] = write_way;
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

  // Queue what the walk added, or what the sweep did not find
  assign result_lanes = {PROBES{fire}} & (stage_insert_reg ? added : missing);
  assign result_gen = stage_gen_reg;
  assign result_full = full;
  assign busy = stage_valid_reg;
  assign empty = empty_reg;

endmodule
