// Selector checker

module bol_selector_chk #(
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
    input logic sel_start,
    input logic sel_done,
    input logic sel_found,
    input logic [9:0] sel_gen,
    input logic [6:0] sel_rank,
    input logic [7:0] sel_mask,
    input logic empty,
    input logic [MAX_GENS-1:0] valid_reg,
    input logic [MAX_GENS*7-1:0] rank_reg,
    input logic [MAX_GENS*8-1:0] mask_reg,
    input logic [120*11-1:0] count_reg,
    input logic [10:0] total_reg,
    input logic [NUM_ENGINES-1:0] upd_valid_q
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

  localparam int TopRank = 120;
  localparam int GenW = 10;
  localparam int RankW = 7;
  localparam int MaskW = 8;
  localparam int CountW = 11;

  function automatic int unsigned rank_of(int g);
    return int'(rank_reg[g*RankW+:RankW]);
  endfunction

  function automatic bit valid_of(int g);
    return g < MAX_GENS && valid_reg[g];
  endfunction

  // Updates arrive outside selections
  property p_no_update_in_selection;
    @(posedge clk) disable iff (!rst_n || !reset_seen) sel_start |-> (upd_valid == '0) [* SELECT_LATENCY];
  endproperty
  a_no_update_in_selection :
  assert property (p_no_update_in_selection)
  else $error("update arrived while a selection was in flight");

  // Fixed selection latency
  a_done_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_start |-> ##SELECT_LATENCY sel_done)
  else $error("sel_done missing %0d cycles after sel_start", SELECT_LATENCY);

  a_done_has_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sel_done |-> $past(
      sel_start, SELECT_LATENCY
  ))
  else $error("sel_done without sel_start");

  // Clear empties the store in one cycle
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear |=> empty && valid_reg == '0)
  else $error("entries left after clear");

  // Empty is the registered total
  a_empty_total :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) empty == (total_reg == '0))
  else $error("empty disagrees with the entry total");

  // Check update payloads
  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (upd_valid[e]) begin
          a_gen_range :
          assert (int'(upd_gen[e*GenW+:GenW]) < MAX_GENS)
          else
            $error("engine %0d update for generator %0d past MAX_GENS", e, upd_gen[e*GenW+:GenW]);
          a_rank_range :
          assert (int'(upd_rank[e*RankW+:RankW]) <= TopRank)
          else $error("engine %0d update with rank %0d", e, upd_rank[e*RankW+:RankW]);
          for (int f = e + 1; f < NUM_ENGINES; f++) begin
            a_distinct_gens :
            assert (!upd_valid[f] || upd_gen[f*GenW+:GenW] != upd_gen[e*GenW+:GenW])
            else
              $error(
                  "engines %0d and %0d update generator %0d together", e, f, upd_gen[e*GenW+:GenW]
              );
          end
        end
      end
    end
  end

  // Recount the entries by rank once the update pipeline is empty
  // The counts are a function of the store alone, so they are recounted only
  // when the store or its counts changed since the last recount. A recount
  // in every cycle cost a walk of every generator per cycle.
  logic [MAX_GENS-1:0] valid_counted;
  logic [MAX_GENS*RankW-1:0] rank_counted;
  logic [TopRank*CountW-1:0] count_counted;
  logic [CountW-1:0] total_counted;
  logic counted;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      counted <= 1'b0;
    end else if (upd_valid_q == '0 && (!counted || valid_reg != valid_counted ||
                                       rank_reg != rank_counted || count_reg != count_counted ||
                                       total_reg != total_counted)) begin
      int unsigned histogram[TopRank+1];
      int unsigned valid_total;
      for (int r = 0; r <= TopRank; r++) histogram[r] = 0;
      valid_total = 0;
      for (int g = 0; g < MAX_GENS; g++) begin
        if (valid_reg[g]) begin
          valid_total++;
          if (rank_of(g) <= TopRank) histogram[rank_of(g)]++;
        end
      end

      a_total_count :
      assert (valid_total == int'(total_reg))
      else $error("total %0d but %0d valid entries", total_reg, valid_total);
      a_no_rank_zero :
      assert (histogram[0] == 0)
      else $error("%0d valid entries hold rank 0", histogram[0]);
      for (int r = 1; r <= TopRank; r++) begin
        a_rank_count :
        assert (histogram[r] == int'(count_reg[(r-1)*CountW+:CountW]))
        else
          $error(
              "rank %0d count %0d but %0d valid entries",
              r,
              count_reg[(r-1)*CountW+:CountW],
              histogram[r]
          );
      end

      counted <= 1'b1;
      valid_counted <= valid_reg;
      rank_counted <= rank_reg;
      count_counted <= count_reg;
      total_counted <= total_reg;
    end
  end

  // Check the reported entry against every entry
  always @(posedge clk) begin
    if (rst_n && reset_seen && sel_done) begin
      if (sel_found) begin
        a_found_valid :
        assert (valid_of(int'(sel_gen)))
        else $error("selected generator %0d is not valid", sel_gen);
        a_found_rank :
        assert (rank_of(int'(sel_gen)) == int'(sel_rank))
        else $error("selected rank %0d, entry holds %0d", sel_rank, rank_of(int'(sel_gen)));
        a_found_mask :
        assert (mask_reg[sel_gen*MaskW+:MaskW] == sel_mask)
        else
          $error("selected mask %02x, entry holds %02x", sel_mask, mask_reg[sel_gen*MaskW+:MaskW]);
        for (int g = 0; g < MAX_GENS; g++) begin
          if (valid_reg[g]) begin
            a_found_best :
            assert (rank_of(
                g
            ) < int'(sel_rank) || (rank_of(
                g
            ) == int'(sel_rank) && g >= int'(sel_gen)))
            else
              $error(
                  "generator %0d (rank %0d) beats selected %0d (rank %0d)",
                  g,
                  rank_of(
                      g
                  ),
                  sel_gen,
                  sel_rank
              );
          end
        end
      end else begin
        a_not_found_empty :
        assert (valid_reg == '0)
        else $error("selection found nothing with %0d valid entries", $countones(valid_reg));
      end
    end
  end

endmodule

bind bol_selector bol_selector_chk #(
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES),
    .SELECT_LATENCY(SELECT_LATENCY)
) u_selector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .upd_valid(upd_valid),
    .upd_gen(upd_gen),
    .upd_rank(upd_rank),
    .sel_start(sel_start),
    .sel_done(sel_done),
    .sel_found(sel_found),
    .sel_gen(sel_gen),
    .sel_rank(sel_rank),
    .sel_mask(sel_mask),
    .empty(empty),
    .valid_reg(valid_reg),
    .rank_reg(rank_reg),
    .mask_reg(mask_reg),
    .count_reg(count_reg),
    .total_reg(total_reg),
    .upd_valid_q(upd_valid_q)
);
