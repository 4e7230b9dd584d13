// Selector proof harness

module bol_selector_formal #(
    parameter integer MAX_GENS = 4,
    parameter integer NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [NUM_ENGINES-1:0] upd_valid,
    input logic [NUM_ENGINES*10-1:0] upd_choice,
    input logic [NUM_ENGINES*7-1:0] upd_rank,
    input logic [NUM_ENGINES*8-1:0] upd_mask,
    input logic sel_start
);

  `include "bol_defs.vh"

  localparam int Latency = 4;
  localparam int TopRank = 120;
  localparam int CountW = BOL_NG_W;

  // Results name generators below MAX_GENS, so the index bits above them
  // are tied to zero, which keeps the store's read of the old entry small
  localparam int IndexW = MAX_GENS > 1 ? $clog2(MAX_GENS) : 1;

  logic [NUM_ENGINES*10-1:0] upd_gen;

  always_comb begin
    upd_gen = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      upd_gen[e*10+:IndexW] = upd_choice[e*10+:IndexW];
    end
  end

  logic sel_done;
  logic sel_found;
  logic [BOL_GEN_W-1:0] sel_gen;
  logic [BOL_RANK_W-1:0] sel_rank;
  logic [BOL_MASK_W-1:0] sel_mask;
  logic empty;

  bol_selector #(
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_selector (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .upd_valid(upd_valid),
      .upd_gen  (upd_gen),
      .upd_rank (upd_rank),
      .upd_mask (upd_mask),
      .sel_start(sel_start),
      .sel_done (sel_done),
      .sel_found(sel_found),
      .sel_gen  (sel_gen),
      .sel_rank (sel_rank),
      .sel_mask (sel_mask),
      .empty    (empty)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Selections in flight, and a clear or reset met since each started
  logic [Latency-1:0] started;
  logic [Latency-1:0] cleared;
  wire in_flight = |started[Latency-2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      started <= {started[Latency-2:0], sel_start};
    end
    cleared <= {cleared[Latency-2:0], 1'b0} | {Latency{clear || !rst_n}};
  end

  // Keep the inputs to the lane's rules
  // Results name distinct generators inside the build with a rank of the
  // table, and none arrives from a selection's start until its done. A
  // selection starts only once the one before it has ended.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      assume (!upd_valid[e] || upd_gen[e*10+:10] < 10'(MAX_GENS));
      assume (!upd_valid[e] || upd_rank[e*7+:7] <= 7'(TopRank));
      for (int f = e + 1; f < NUM_ENGINES; f++) begin
        assume (!upd_valid[e] || !upd_valid[f] || upd_gen[e*10+:10] != upd_gen[f*10+:10]);
      end
    end
    no_update_in_selection : assume (upd_valid == '0 || (!sel_start && !in_flight));
    no_overlap : assume (!sel_start || !in_flight);
  end

  // Entries written since the last clear
  // The last result of a generator is its entry, and a rank of 0 leaves it
  // without one. A result in the cycle of a clear or reset is dropped.
  logic [MAX_GENS-1:0] held;
  logic [MAX_GENS*BOL_RANK_W-1:0] held_rank;
  logic [MAX_GENS*BOL_MASK_W-1:0] held_mask;

  always_ff @(posedge clk) begin
    for (int g = 0; g < MAX_GENS; g++) begin
      if (!rst_n || clear) begin
        held[g] <= 1'b0;
      end else begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (upd_valid[e] && upd_gen[e*10+:10] == 10'(g)) begin
            held[g] <= upd_rank[e*7+:7] != 0;
            held_rank[g*BOL_RANK_W+:BOL_RANK_W] <= upd_rank[e*7+:7];
            held_mask[g*BOL_MASK_W+:BOL_MASK_W] <= upd_mask[e*8+:8];
          end
        end
      end
    end
  end

  function automatic logic [BOL_RANK_W-1:0] rank_of(input int g);
    return held_rank[g*BOL_RANK_W+:BOL_RANK_W];
  endfunction

  // Best held entry: highest rank, then lowest generator
  logic best_found;
  logic [BOL_GEN_W-1:0] best_gen;

  always_comb begin
    best_found = 1'b0;
    best_gen   = '0;
    for (int g = MAX_GENS - 1; g >= 0; g--) begin
      if (held[g] && (!best_found || rank_of(g) >= rank_of(int'(best_gen)))) begin
        best_found = 1'b1;
        best_gen   = BOL_GEN_W'(g);
      end
    end
  end

  // Results written in the last two cycles
  logic [1:0] recent_update;

  always_ff @(posedge clk) begin
    recent_update <= {recent_update[0], |upd_valid};
  end

  // Selection result
  always_ff @(posedge clk) begin
    if (!first_cycle && rst_n) begin
      done_after_start : assert (sel_done == started[Latency-1]);
    end
    if (!first_cycle && rst_n && sel_done && cleared[Latency-1]) begin
      nothing_survives_clear : assert (!sel_found);
    end
    if (!first_cycle && rst_n && sel_done && !cleared[Latency-1]) begin
      found_when_held : assert (sel_found == best_found);
    end
    if (!first_cycle && rst_n && sel_done && !cleared[Latency-1] && best_found) begin
      names_best :
      assert (sel_gen == best_gen && sel_rank == rank_of(
          int'(best_gen)
      ) && sel_mask == held_mask[best_gen*BOL_MASK_W+:BOL_MASK_W]);
    end
    if (!first_cycle && rst_n && recent_update == 2'b00) begin
      empty_when_none : assert (empty == (held == '0));
    end
  end

  // Points the proof must reach
  always_ff @(posedge clk) begin
    if (!first_cycle && rst_n && sel_done && !cleared[Latency-1]) begin
      rank_beats_index : cover (sel_found && sel_gen == 1 && held[0]);
      index_breaks_tie : cover (sel_found && held[0] && held[1] && rank_of(0) == rank_of(1));
    end
    if (!first_cycle && rst_n && sel_done && cleared[Latency-1]) begin
      cleared_in_flight : cover (!sel_found);
    end
  end

endmodule
