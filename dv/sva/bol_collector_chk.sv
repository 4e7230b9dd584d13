// Collector checker

module bol_collector_chk #(
    parameter integer MAX_GENS = 1024,
    parameter integer NUM_ENGINES = 4,
    parameter integer WINDOW = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [10:0] num_gens,
    input logic [10:0] num_checks,
    input logic epoch_start,
    input logic epoch_first,
    input logic abort,
    input logic [MAX_GENS-1:0] live,
    input logic changed_valid,
    input logic [16*10-1:0] changed_checks,
    input logic [15:0] changed_mask,
    input logic c2g_rd_en,
    input logic [9:0] c2g_rd_index,
    input logic [164:0] c2g_rd_data,
    input logic adj_hold,
    input logic [NUM_ENGINES-1:0] adj_rd_en,
    input logic [NUM_ENGINES*10-1:0] adj_rd_index,
    input logic [NUM_ENGINES-1:0] disp_valid,
    input logic [NUM_ENGINES*10-1:0] disp_gen,
    input logic busy,
    input logic done,
    input logic overflow,
    input logic set_empty,
    input logic [WINDOW-1:0] window_valid,
    input logic [WINDOW*10-1:0] window_gen,
    input logic [WINDOW*(WINDOW-1)/2-1:0] window_same,
    input logic [1:0] window_left,
    input logic [3:0] queue_count,
    input logic [2:0] queue_flags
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

  function automatic logic [2:0] bank_of(logic [GenW-1:0] gen);
    return gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
  endfunction

  function automatic logic same_bank(logic [GenW-1:0] first, logic [GenW-1:0] second);
    return bank_of(first) == bank_of(second);
  endfunction

  // Epoch starts only on an idle collector
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) epoch_start |-> !busy)
  else $error("epoch_start while the collector is busy");

  // Geometry holds during an epoch
  a_num_gens_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy && !epoch_start |-> $stable(num_gens))
  else $error("num_gens changed during an epoch");

  // Done is a single pulse on an idle collector
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> !busy ##1 !done)
  else $error("done longer than one cycle or while busy");

  // Each read becomes a dispatch in the next cycle
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_port
    a_read_dispatch :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        adj_rd_en[e] |=> disp_valid[e] && disp_gen[e*GenW+:GenW] == $past(
        adj_rd_index[e*GenW+:GenW]
    ))
    else $error("engine %0d read without a dispatch", e);

    a_dispatch_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) disp_valid[e] |-> $past(adj_rd_en[e]))
    else $error("engine %0d dispatch without a read", e);
  end

  // Ports enabled together address distinct banks
  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int f = e + 1; f < NUM_ENGINES; f++) begin
          if (adj_rd_en[e] && adj_rd_en[f]) begin
            a_distinct_banks :
            assert (bank_of(adj_rd_index[e*GenW+:GenW]) != bank_of(adj_rd_index[f*GenW+:GenW]))
            else
              $error(
                  "ports %0d and %0d read generators %0d and %0d in bank %0d",
                  e,
                  f,
                  adj_rd_index[e*GenW+:GenW],
                  adj_rd_index[f*GenW+:GenW],
                  bank_of(
                      adj_rd_index[e*GenW+:GenW]
                  )
              );
          end
        end
      end
    end
  end

  // Held bank relation matches the window's generators
  // The relation is compared when a vector enters the window and kept while
  // it waits, so a stale bit would pass two reads to one bank. The pairs are
  // compared again only when the window changed since the last comparison,
  // which gives the same verdict as a comparison in every cycle.
  logic [WINDOW-1:0] window_valid_checked;
  logic [WINDOW*GenW-1:0] window_gen_checked;
  logic [WINDOW*(WINDOW-1)/2-1:0] window_same_checked;
  logic window_checked;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      window_checked <= 1'b0;
    end else if (!window_checked || window_valid != window_valid_checked ||
                 window_gen != window_gen_checked || window_same != window_same_checked) begin
      for (int i = 1; i < WINDOW; i++) begin
        for (int j = 0; j < i; j++) begin
          if (window_valid[i] && window_valid[j]) begin
            a_window_same :
            assert (window_same[i*(i-1)/2+j] == same_bank(
                window_gen[i*GenW+:GenW], window_gen[j*GenW+:GenW]
            ))
            else $error("window elements %0d and %0d hold a stale bank relation", i, j);
          end
        end
      end
      window_checked <= 1'b1;
      window_valid_checked <= window_valid;
      window_gen_checked <= window_gen;
      window_same_checked <= window_same;
    end
  end

  // Flags kept beside the window and the queue count agree with them
  localparam int QueueDepth = (MAX_GENS < 64) ? 4 : 8;

  a_window_left :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      window_left == {|window_valid[WINDOW-1:WINDOW/2], |window_valid[WINDOW/2-1:0]})
  else $error("window half flags %b do not match the window", window_left);

  a_queue_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_flags == {queue_count > 1, queue_count != 0, int'(queue_count) != QueueDepth})
  else $error("queue flags %b do not match the count %0d", queue_flags, queue_count);

  // The window is empty in the cycle that finishes the epoch
  a_window_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> $past(window_valid == '0))
  else $error("done with generators left in the dispatch window");

  // No read while another reader owns the adjacency banks
  a_hold_respected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) adj_hold |-> adj_rd_en == '0)
  else $error("adjacency read during adj_hold");

  // Nothing after an abort until the next epoch
  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      abort |=> disp_valid == '0 && !done && !busy && !overflow)
  else $error("collector active in the cycle after abort");

  // The set is cleared at every epoch start and abort
  a_set_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) epoch_start || abort |=> set_empty)
  else $error("hash set not empty after a restart");

  // Expected content of the epoch
  // The walk list is the live syndrome below num_checks at a first epoch,
  // else the checks of the last changed_valid. Every fetched entry's
  // generators below num_gens must be dispatched exactly once, and nothing
  // else, unless the set overflowed, when every generator is.
  // A changed list may name a check in several slots, so a check may be
  // read as often as the list names it, and at least once.
  localparam int Checks = MAX_GENS;
  localparam int CountW = 5;
  logic epoch_active;
  logic epoch_overflow;
  logic [10:0] epoch_gens;
  logic [MAX_GENS-1:0] seen;
  logic [MAX_GENS-1:0] expected;
  logic [Checks-1:0] walk_list;
  logic [Checks-1:0] fetched;
  logic [Checks-1:0] changed_list;
  logic [Checks-1:0][CountW-1:0] walk_count;
  logic [Checks-1:0][CountW-1:0] fetch_count;
  logic [Checks-1:0][CountW-1:0] changed_count;
  logic changed_seen;
  logic fetch_pending;
  logic [9:0] fetch_check;

  function automatic logic [Checks-1:0] list_of(input logic [16*10-1:0] checks,
                                                input logic [15:0] mask, input logic [10:0] limit);
    logic [Checks-1:0] list;
    list = '0;
    for (int k = 0; k < 16; k++) begin
      if (mask[k] && int'(checks[k*10+:10]) < int'(limit) && int'(checks[k*10+:10]) < Checks) begin
        list[checks[k*10+:10]] = 1'b1;
      end
    end
    return list;
  endfunction

  function automatic logic [Checks-1:0][CountW-1:0] count_of(
      input logic [16*10-1:0] checks, input logic [15:0] mask, input logic [10:0] limit);
    logic [Checks-1:0][CountW-1:0] count;
    count = '0;
    for (int k = 0; k < 16; k++) begin
      if (mask[k] && int'(checks[k*10+:10]) < int'(limit) && int'(checks[k*10+:10]) < Checks) begin
        count[checks[k*10+:10]] = count[checks[k*10+:10]] + 1'b1;
      end
    end
    return count;
  endfunction

  // Generators dispatched in this cycle, and of the epoch's range
  logic [MAX_GENS-1:0] dispatched_now;
  logic [MAX_GENS-1:0] epoch_range;
  logic dispatch_twice;

  always_comb begin
    dispatched_now = '0;
    dispatch_twice = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (disp_valid[e] && int'(disp_gen[e*GenW+:GenW]) < MAX_GENS) begin
        dispatch_twice = dispatch_twice || dispatched_now[disp_gen[e*GenW+:GenW]];
        dispatched_now[disp_gen[e*GenW+:GenW]] = 1'b1;
      end
    end
    for (int g = 0; g < MAX_GENS; g++) begin
      epoch_range[g] = g < int'(epoch_gens);
    end
  end

  // Every dispatch inside an epoch, in range and new in the epoch
  a_dispatch_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) disp_valid != '0 |-> epoch_active)
  else $error("dispatch outside an epoch");

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_dispatch
    a_dispatch_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        disp_valid[e] |-> int'(disp_gen[e*GenW+:GenW]) < int'(epoch_gens))
    else $error("generator %0d dispatched past num_gens %0d", disp_gen[e*GenW+:GenW], epoch_gens);
  end

  a_dispatch_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !dispatch_twice && (seen & dispatched_now) == '0)
  else $error("a generator dispatched twice in one epoch");

  // At done every expected generator dispatched, or all after a fill
  a_dispatch_all :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done |-> (epoch_range & (epoch_overflow ? {MAX_GENS{1'b1}} : expected) & ~seen) == '0)
  else $error("a generator never dispatched before done");

  a_dispatch_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done && !epoch_overflow |-> (seen & ~expected) == '0)
  else $error("a generator dispatched but adjacent to no walked check");

  a_done_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> epoch_active)
  else $error("done outside an epoch");

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      epoch_active <= 1'b0;
      epoch_overflow <= 1'b0;
      epoch_gens <= '0;
      seen <= '0;
      expected <= '0;
      fetched <= '0;
      fetch_count <= '0;
      walk_list <= '0;
      walk_count <= '0;
      changed_seen <= 1'b0;
      fetch_pending <= 1'b0;
    end else begin
      seen <= seen | dispatched_now;

      // Follow the walk through the check-to-generator reads
      fetch_pending <= c2g_rd_en;
      fetch_check <= c2g_rd_index;
      if (c2g_rd_en) begin
        a_fetch_in_epoch :
        assert (epoch_active)
        else $error("check-to-generator read outside an epoch");
        a_fetch_range :
        assert (int'(c2g_rd_index) < Checks)
        else $error("check %0d read, past the build's checks", c2g_rd_index);
        if (int'(c2g_rd_index) < Checks) begin
          a_fetch_listed :
          assert (walk_list[c2g_rd_index] && fetch_count[c2g_rd_index] < walk_count[c2g_rd_index])
          else
            $error("check %0d read but not listed, or read more often than listed", c2g_rd_index);
          fetched[c2g_rd_index] <= 1'b1;
          fetch_count[c2g_rd_index] <= fetch_count[c2g_rd_index] + 1'b1;
        end
      end
      if (fetch_pending && epoch_active && !overflow && !epoch_overflow) begin
        for (int k = 0; k < 16; k++) begin
          if (k < int'(c2g_rd_data[4:0]) && int'(c2g_rd_data[5+k*10+:10]) < int'(epoch_gens) &&
              int'(c2g_rd_data[5+k*10+:10]) < MAX_GENS) begin
            expected[c2g_rd_data[5+k*10+:10]] <= 1'b1;
          end
        end
      end

      if (overflow) begin
        a_overflow_in_epoch :
        assert (epoch_active && !epoch_overflow)
        else $error("overflow outside an epoch, or twice in one");
        epoch_overflow <= 1'b1;
      end

      if (done) begin
        if (!epoch_overflow) begin
          a_walk_complete :
          assert (fetched == walk_list)
          else $error("walk ended with listed checks unread");
        end
        epoch_active <= 1'b0;
      end

      if (changed_valid) begin
        changed_list  <= list_of(changed_checks, changed_mask, num_checks);
        changed_count <= count_of(changed_checks, changed_mask, num_checks);
        changed_seen  <= 1'b1;
      end

      if (epoch_start) begin
        epoch_active <= 1'b1;
        epoch_overflow <= 1'b0;
        epoch_gens <= num_gens;
        seen <= '0;
        expected <= '0;
        fetched <= '0;
        fetch_count <= '0;
        changed_seen <= 1'b0;
        if (epoch_first) begin
          for (int c = 0; c < Checks; c++) begin
            walk_list[c]  <= live[c] && c < int'(num_checks);
            walk_count[c] <= {{(CountW - 1) {1'b0}}, live[c] && c < int'(num_checks)};
          end
        end else if (changed_valid) begin
          walk_list  <= list_of(changed_checks, changed_mask, num_checks);
          walk_count <= count_of(changed_checks, changed_mask, num_checks);
        end else if (changed_seen) begin
          walk_list  <= changed_list;
          walk_count <= changed_count;
        end else begin
          walk_list  <= '0;
          walk_count <= '0;
        end
      end

      if (abort) begin
        epoch_active <= 1'b0;
      end
    end
  end

endmodule

bind bol_collector bol_collector_chk #(
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES),
    .WINDOW(2 * PROBES)
) u_collector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .num_gens(num_gens),
    .num_checks(num_checks),
    .epoch_start(epoch_start),
    .epoch_first(epoch_first),
    .abort(abort),
    .live(live),
    .changed_valid(changed_valid),
    .changed_checks(changed_checks),
    .changed_mask(changed_mask),
    .c2g_rd_en(c2g_rd_en),
    .c2g_rd_index(c2g_rd_index),
    .c2g_rd_data(c2g_rd_data),
    .adj_hold(adj_hold),
    .adj_rd_en(adj_rd_en),
    .adj_rd_index(adj_rd_index),
    .disp_valid(disp_valid),
    .disp_gen(disp_gen),
    .busy(busy),
    .done(done),
    .overflow(overflow),
    .set_empty(set_empty),
    .window_valid(u_dispatch.window_valid_reg),
    .window_gen(u_dispatch.window_gen_reg),
    .window_same(u_dispatch.window_same_reg),
    .window_left({u_dispatch.second_left_reg, u_dispatch.head_left_reg}),
    .queue_count(u_dispatch.queue_count_reg),
    .queue_flags({u_dispatch.queue_two_reg, u_dispatch.queue_one_reg, u_dispatch.queue_room_reg})
);

// Hash set checker

module bol_hash_set_chk #(
    parameter integer INDEX_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [64*4-1:0] valid_rows,
    input logic [64*4*INDEX_W-1:0] gen_rows,
    input logic [64*4-1:0] write_ways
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

  localparam int Buckets = 64;
  localparam int Ways = 4;
  localparam int GenW = 10;

  function automatic logic [5:0] hash_first(logic [GenW-1:0] gen);
    return gen[5:0] ^ {gen[8:6], gen[9:7]};
  endfunction

  function automatic logic [5:0] hash_second(logic [GenW-1:0] gen);
    return gen[9:4] ^ {gen[1:0], gen[3:0]};
  endfunction

  function automatic logic [GenW-1:0] entry(int bucket, int way);
    return GenW'(gen_rows[(bucket*Ways+way)*INDEX_W+:INDEX_W]);
  endfunction

  // A write never lands on a taken way, and a bucket takes one per cycle
  // A fifth entry for a bucket shows as a write onto a valid way.
  always @(posedge clk) begin
    if (rst_n && reset_seen && !clear) begin
      for (int b = 0; b < Buckets; b++) begin
        a_bucket_way_free :
        assert ((write_ways[b*Ways+:Ways] & valid_rows[b*Ways+:Ways]) == '0)
        else $error("bucket %0d written on a taken way, a fifth entry", b);
        a_bucket_one_write :
        assert ($onehot0(write_ways[b*Ways+:Ways]))
        else $error("bucket %0d written on two ways in one cycle", b);
      end
    end
  end

  // Every entry sits in one of its own buckets, and no generator twice
  // A generator can only sit in its two candidate buckets, so comparing
  // each entry with the rest of its row and with the other candidate row
  // covers every pair that could hold one generator.
  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int b = 0; b < Buckets; b++) begin
        for (int w = 0; w < Ways; w++) begin
          if (valid_rows[b*Ways+w]) begin
            logic [GenW-1:0] gen;
            int other;
            gen = entry(b, w);
            a_entry_bucket :
            assert (int'(hash_first(gen)) == b || int'(hash_second(gen)) == b)
            else $error("generator %0d sits in bucket %0d, not one of its own", gen, b);
            other = int'(hash_first(gen)) == b ? int'(hash_second(gen)) : int'(hash_first(gen));
            for (int v = 0; v < Ways; v++) begin
              if (v != w && valid_rows[b*Ways+v]) begin
                a_once_in_row :
                assert (entry(b, v) != gen)
                else $error("generator %0d sits twice in bucket %0d", gen, b);
              end
              if (other != b && valid_rows[other*Ways+v]) begin
                a_once_in_set :
                assert (entry(other, v) != gen)
                else $error("generator %0d sits in buckets %0d and %0d", gen, b, other);
              end
            end
          end
        end
      end
    end
  end

endmodule

bind bol_hash_set bol_hash_set_chk #(
    .INDEX_W(INDEX_W)
) u_hash_set_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .valid_rows(valid_rows),
    .gen_rows(gen_rows),
    .write_ways(write_ways)
);

// Walk checker

module bol_collector_walk_chk #(
    parameter integer WORDS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [WORDS-1:0] word_any,
    input logic [WORDS-1:0] word_pick
);

  // Hold the checks off until reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The picked word is the lowest word that still holds a set bit
  a_word_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      word_pick == (word_any & (~word_any + 1'b1)))
  else $error("picked word mask %h is not the lowest word of %h", word_pick, word_any);

endmodule

bind bol_collector_walk bol_collector_walk_chk #(
    .WORDS(WORDS)
) u_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .word_any(word_any_reg),
    .word_pick(word_pick_reg)
);
