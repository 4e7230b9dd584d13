// Collector proof harness

module bol_collector_formal #(
    parameter integer MAX_GENS = 4,
    parameter integer NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic epoch_start,
    input logic epoch_first,
    input logic abort,
    input logic [MAX_GENS-1:0] live,
    input logic changed_valid,
    input logic [16*10-1:0] changed_checks,
    input logic [15:0] changed_mask,
    input logic adj_hold,
    input logic [10:0] num_gens_choice,
    input logic [10:0] num_checks_choice,
    input logic [MAX_GENS*(5+16*10)-1:0] table_choice
);

  `include "bol_defs.vh"

  localparam integer GenW = 10;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Geometry and check-to-generator table, free constants
  // They are taken from free inputs in the first cycle and held in flops
  // with a mux. A flop that only holds itself would be optimised into an
  // unknown that takes a new value at every use.
  logic [BOL_NG_W-1:0] num_gens;
  logic [BOL_NG_W-1:0] num_checks;
  logic [MAX_GENS*BOL_C2G_W-1:0] table_bits;
  logic [BOL_NG_W-1:0] num_gens_reg;
  logic [BOL_NG_W-1:0] num_checks_reg;
  logic [MAX_GENS*BOL_C2G_W-1:0] table_reg;
  logic [BOL_C2G_W-1:0] table_entry[MAX_GENS];

  assign num_gens   = first_cycle ? num_gens_choice : num_gens_reg;
  assign num_checks = first_cycle ? num_checks_choice : num_checks_reg;
  assign table_bits = first_cycle ? table_choice : table_reg;

  always_ff @(posedge clk) begin
    num_gens_reg <= num_gens;
    num_checks_reg <= num_checks;
    table_reg <= table_bits;
  end

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      table_entry[check] = table_bits[check*BOL_C2G_W+:BOL_C2G_W];
    end
  end

  always_comb begin
    geometry_fits :
    assume (num_gens >= 1 && num_gens <= MAX_GENS && num_checks >= 1 && num_checks <= MAX_GENS);
  end

  // Table read port, one cycle of latency
  logic c2g_rd_en;
  logic [BOL_CHECK_W-1:0] c2g_rd_index;
  logic [BOL_C2G_W-1:0] c2g_rd_data;

  always_ff @(posedge clk) begin
    if (c2g_rd_en) begin
      c2g_rd_data <= table_entry[c2g_rd_index[$clog2(MAX_GENS)-1:0]];
    end
  end

  logic [NUM_ENGINES-1:0] adj_rd_en;
  logic [NUM_ENGINES*GenW-1:0] adj_rd_index;
  logic [NUM_ENGINES-1:0] disp_valid;
  logic [NUM_ENGINES*GenW-1:0] disp_gen;
  logic busy;
  logic done;
  logic overflow;
  logic set_empty;

  bol_collector #(
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_collector (
      .clk           (clk),
      .rst_n         (rst_n),
      .num_gens      (num_gens),
      .num_checks    (num_checks),
      .epoch_start   (epoch_start),
      .epoch_first   (epoch_first),
      .abort         (abort),
      .live          (live),
      .changed_valid (changed_valid),
      .changed_checks(changed_checks),
      .changed_mask  (changed_mask),
      .c2g_rd_en     (c2g_rd_en),
      .c2g_rd_index  (c2g_rd_index),
      .c2g_rd_data   (c2g_rd_data),
      .adj_hold      (adj_hold),
      .adj_rd_en     (adj_rd_en),
      .adj_rd_index  (adj_rd_index),
      .disp_valid    (disp_valid),
      .disp_gen      (disp_gen),
      .busy          (busy),
      .done          (done),
      .overflow      (overflow),
      .set_empty     (set_empty)
  );

  // Start in reset, and start an epoch only on an idle collector
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    start_when_idle : assume (!epoch_start || (!busy && !abort));
  end

  // Generators of one check's entry
  function automatic logic [MAX_GENS-1:0] entry_gens(input integer check);
    entry_gens = '0;
    for (int slot = 0; slot < 16; slot++) begin
      if (slot < int'(table_entry[check][0+:BOL_CHECK_GENS_W]) &&
          int'(table_entry[check][BOL_C2G_GEN_LSB+slot*GenW+:GenW]) < int'(num_gens)) begin
        entry_gens[table_entry[check][BOL_C2G_GEN_LSB+slot*GenW+:GenW]] = 1'b1;
      end
    end
  endfunction

  // Checks of a changed list inside the geometry
  function automatic logic [MAX_GENS-1:0] list_checks(input logic [16*10-1:0] checks,
                                                      input logic [15:0] mask);
    list_checks = '0;
    for (int slot = 0; slot < 16; slot++) begin
      if (mask[slot] && int'(checks[slot*10+:10]) < int'(num_checks)) begin
        list_checks[checks[slot*10+:10]] = 1'b1;
      end
    end
  endfunction

  function automatic logic [MAX_GENS-1:0] walk_gens(input logic [MAX_GENS-1:0] checks);
    walk_gens = '0;
    for (int check = 0; check < MAX_GENS; check++) begin
      if (checks[check]) begin
        walk_gens = walk_gens | entry_gens(check);
      end
    end
  endfunction

  // Expected generators of the epoch
  // A first epoch walks the live checks below the check count, any other
  // epoch the checks of the last changed list since the previous start.
  logic [MAX_GENS-1:0] all_gens;
  logic [MAX_GENS-1:0] changed_list;
  logic changed_seen;
  logic epoch_active;
  logic epoch_overflow;
  logic [MAX_GENS-1:0] expected;
  logic [MAX_GENS-1:0] seen;
  logic [MAX_GENS-1:0] dispatched_now;
  logic twice_now;

  always_comb begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      all_gens[gen] = gen < int'(num_gens);
    end
    dispatched_now = '0;
    twice_now = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (disp_valid[engine]) begin
        if (int'(disp_gen[engine*GenW+:GenW]) < MAX_GENS) begin
          if (dispatched_now[disp_gen[engine*GenW+:GenW]]) begin
            twice_now = 1'b1;
          end
          dispatched_now[disp_gen[engine*GenW+:GenW]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed_seen <= 1'b0;
      epoch_active <= 1'b0;
      epoch_overflow <= 1'b0;
      seen <= '0;
    end else begin
      seen <= seen | dispatched_now;
      if (overflow) begin
        epoch_overflow <= 1'b1;
      end
      if (changed_valid) begin
        changed_list <= list_checks(changed_checks, changed_mask);
        changed_seen <= 1'b1;
      end
      if (done || abort) begin
        epoch_active <= 1'b0;
      end
      if (epoch_start) begin
        epoch_active <= 1'b1;
        epoch_overflow <= 1'b0;
        seen <= '0;
        changed_seen <= 1'b0;
        if (epoch_first) begin
          expected <= walk_gens(live & all_gens_checks(num_checks));
        end else if (changed_valid) begin
          expected <= walk_gens(list_checks(changed_checks, changed_mask));
        end else if (changed_seen) begin
          expected <= walk_gens(changed_list);
        end else begin
          expected <= '0;
        end
      end
    end
  end

  function automatic logic [MAX_GENS-1:0] all_gens_checks(input logic [BOL_NG_W-1:0] count);
    for (int check = 0; check < MAX_GENS; check++) begin
      all_gens_checks[check] = check < int'(count);
    end
  endfunction

  // Exactly once across the walk and the sweep
  // Every dispatch is new in its epoch and expected, unless the set filled,
  // and at done every expected generator, or after a fill every generator
  // of the lane, has been dispatched.
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      if (disp_valid != '0) begin
        dispatch_in_epoch : assert (epoch_active);
      end
      dispatch_once : assert (!twice_now && (seen & dispatched_now) == '0);
      dispatch_in_range :
      assert ((dispatched_now & ~all_gens) == '0 && (disp_valid == '0 || dispatched_now != '0));
      dispatch_expected : assert (epoch_overflow || overflow || (dispatched_now & ~expected) == '0);
      if (done) begin
        done_in_epoch : assert (epoch_active);
        dispatch_all : assert ((seen | dispatched_now) == (epoch_overflow ? all_gens : expected));
      end
    end
  end

  // Reach points
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      walk_done : cover (done && !epoch_overflow && expected != '0);
      sweep_done : cover (done && epoch_overflow);
    end
  end

endmodule
