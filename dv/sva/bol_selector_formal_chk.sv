// Selector result checker

module bol_selector_formal_chk #(
    parameter integer MAX_GENS = 1024,
    parameter integer NUM_ENGINES = 4,
    parameter integer SELECT_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [NUM_ENGINES-1:0] upd_valid,
    input logic [NUM_ENGINES*10-1:0] upd_gen,
    input logic [NUM_ENGINES*7-1:0] upd_rank,
    input logic [NUM_ENGINES*8-1:0] upd_mask,
    input logic sel_start,
    input logic sel_done,
    input logic sel_found,
    input logic [9:0] sel_gen,
    input logic [6:0] sel_rank,
    input logic [7:0] sel_mask,
    input logic empty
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
  localparam int RankW = 7;
  localparam int MaskW = 8;

  // Entries written since the last clear
  // The last result of a generator is its entry, and a rank of 0 leaves it
  // without one. A result in the cycle of a clear or reset is dropped.
  logic [MAX_GENS-1:0] held;
  logic [RankW-1:0] held_rank[MAX_GENS];
  logic [MaskW-1:0] held_mask[MAX_GENS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (upd_valid[e] && int'(upd_gen[e*GenW+:GenW]) < MAX_GENS) begin
          held[upd_gen[e*GenW+:GenW]] <= upd_rank[e*RankW+:RankW] != 0;
          held_rank[upd_gen[e*GenW+:GenW]] <= upd_rank[e*RankW+:RankW];
          held_mask[upd_gen[e*GenW+:GenW]] <= upd_mask[e*MaskW+:MaskW];
        end
      end
    end
  end

  // Selections in flight, and a clear or reset met since each started
  logic [SELECT_LATENCY-1:0] started;
  logic [SELECT_LATENCY-1:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      started <= '0;
    end else begin
      started <= {started[SELECT_LATENCY-2:0], sel_start};
    end
    cleared <= {cleared[SELECT_LATENCY-2:0], 1'b0} | {SELECT_LATENCY{clear || !rst_n}};
  end

  // Best held entry, highest rank then lowest generator
  // It is found one cycle before the selection ends, since no result may
  // arrive from the start of a selection until its end.
  logic best_found;
  logic [GenW-1:0] best_gen;
  logic [RankW-1:0] best_rank;
  logic [MaskW-1:0] best_mask;

  always_ff @(posedge clk) begin
    if (started[SELECT_LATENCY-2]) begin
      logic found;
      int unsigned gen;
      found = 1'b0;
      gen   = 0;
      for (int g = MAX_GENS - 1; g >= 0; g--) begin
        if (held[g] && (!found || held_rank[g] >= held_rank[gen])) begin
          found = 1'b1;
          gen   = g;
        end
      end
      best_found <= found;
      best_gen   <= GenW'(gen);
      best_rank  <= found ? held_rank[gen] : '0;
      best_mask  <= found ? held_mask[gen] : '0;
    end
  end

  // Results written in the last two cycles
  logic [1:0] recent_update;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      recent_update <= 2'b00;
    end else begin
      recent_update <= {recent_update[0], |upd_valid};
    end
  end

  a_nothing_survives_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_done && cleared[SELECT_LATENCY-1] |-> !sel_found)
  else $error("%m: selection found generator %0d across a clear", sel_gen);

  a_found_when_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_done && !cleared[SELECT_LATENCY-1] |->
      sel_found == best_found)
  else $error("%m: sel_found %0d with %0d entries held", sel_found, $countones(held));

  a_names_best :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_done && !cleared[SELECT_LATENCY-1] &&
      best_found |-> sel_gen == best_gen && sel_rank == best_rank && sel_mask == best_mask)
  else
    $error(
        "%m: selected generator %0d rank %0d mask %02x, best is %0d rank %0d mask %02x",
        sel_gen,
        sel_rank,
        sel_mask,
        best_gen,
        best_rank,
        best_mask
    );

  a_empty_when_none :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) recent_update == 2'b00 |-> empty == (held == '0))
  else $error("%m: empty %0d with %0d entries held", empty, $countones(held));

endmodule

bind bol_selector bol_selector_formal_chk #(
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES),
    .SELECT_LATENCY(SELECT_LATENCY)
) u_selector_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .upd_valid(upd_valid),
    .upd_gen(upd_gen),
    .upd_rank(upd_rank),
    .upd_mask(upd_mask),
    .sel_start(sel_start),
    .sel_done(sel_done),
    .sel_found(sel_found),
    .sel_gen(sel_gen),
    .sel_rank(sel_rank),
    .sel_mask(sel_mask),
    .empty(empty)
);
