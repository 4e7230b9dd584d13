// Candidate collector

module bol_collector (
    clk,
    rst_n,
    num_gens,
    num_checks,
    epoch_start,
    epoch_first,
    abort,
    live,
    changed_valid,
    changed_checks,
    changed_mask,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    adj_hold,
    adj_rd_en,
    adj_rd_index,
    disp_valid,
    disp_gen,
    busy,
    done,
    overflow,
    set_empty
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BOL_NG_W-1:0] num_gens;
  input wire [BOL_NG_W-1:0] num_checks;
  input wire epoch_start;
  input wire epoch_first;
  // The port name abort is also a C library name, which the lint flags
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  input wire [MAX_GENS-1:0] live;
  input wire changed_valid;
  input wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  input wire [BOL_MAX_ADJ-1:0] changed_mask;
  output wire c2g_rd_en;
  output wire [BOL_CHECK_W-1:0] c2g_rd_index;
  input wire [BOL_C2G_W-1:0] c2g_rd_data;
  input wire adj_hold;
  output wire [NUM_ENGINES-1:0] adj_rd_en;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES-1:0] disp_valid;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen;
  output wire busy;
  output wire done;
  output wire overflow;
  output wire set_empty;

  // Probe lanes, eight per cycle
  // Builds of fewer than 64 generators probe four at a time, which keeps the
  // formal model small.
  localparam integer PROBES = (MAX_GENS < 64) ? 4 : 8;
  localparam integer BUCKET_W = 6;
  localparam integer SET_INDEX_W = (MAX_GENS > 1) ? $clog2(MAX_GENS) : 1;

  // Epoch state
  reg epoch_active_reg;
  reg done_reg;
  reg overflow_reg;
  wire restart = epoch_start || abort;

  // Probe vector and the hash set's grant stage
  wire probe_insert;
  wire [PROBES-1:0] probe_valid;
  wire [PROBES*BOL_GEN_W-1:0] probe_gen;
  wire [PROBES*BUCKET_W-1:0] probe_first;
  wire [PROBES*BUCKET_W-1:0] probe_second;
  wire probe_ready;
  wire [PROBES-1:0] result_lanes;
  wire [PROBES*BOL_GEN_W-1:0] result_gen;
  wire set_full;
  wire set_busy;
  wire queue_room;
  wire sweep;
  wire walk_idle;
  wire dispatch_idle;

  // Check walk and sweep
  bol_collector_walk #(
      .MAX_GENS(MAX_GENS),
      .PROBES  (PROBES)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .num_gens      (num_gens),
      .num_checks    (num_checks),
      .epoch_start   (epoch_start),
      .epoch_first   (epoch_first),
      .abort         (abort),
      .epoch_active  (epoch_active_reg),
      .live          (live),
      .changed_valid (changed_valid),
      .changed_checks(changed_checks),
      .changed_mask  (changed_mask),
      .c2g_rd_en     (c2g_rd_en),
      .c2g_rd_index  (c2g_rd_index),
      .c2g_rd_data   (c2g_rd_data),
      .probe_insert  (probe_insert),
      .probe_valid   (probe_valid),
      .probe_gen     (probe_gen),
      .probe_first   (probe_first),
      .probe_second  (probe_second),
      .probe_ready   (probe_ready),
      .set_full      (set_full),
      .sweep         (sweep),
      .idle          (walk_idle)
  );

  // Hash set
  bol_hash_set #(
      .PROBES (PROBES),
      .INDEX_W(SET_INDEX_W)
  ) u_hash_set (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (restart),
      .probe_insert(probe_insert),
      .probe_valid (probe_valid),
      .probe_gen   (probe_gen),
      .probe_first (probe_first),
      .probe_second(probe_second),
      .probe_ready (probe_ready),
      .result_room (queue_room),
      .result_lanes(result_lanes),
      .result_gen  (result_gen),
      .result_full (set_full),
      .busy        (set_busy),
      .empty       (set_empty)
  );

  // Dispatch queue and window
  bol_collector_dispatch #(
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES),
      .PROBES     (PROBES)
  ) u_dispatch (
      .clk         (clk),
      .rst_n       (rst_n),
      .epoch_start (epoch_start),
      .abort       (abort),
      .epoch_active(epoch_active_reg),
      .push_lanes  (result_lanes),
      .push_gen    (result_gen),
      .queue_room  (queue_room),
      .adj_hold    (adj_hold),
      .adj_rd_en   (adj_rd_en),
      .adj_rd_index(adj_rd_index),
      .disp_valid  (disp_valid),
      .disp_gen    (disp_gen),
      .idle        (dispatch_idle)
  );

  // Finish when nothing is left to probe, grant, queue or read
  wire finish = epoch_active_reg && !epoch_start && walk_idle && !set_busy && dispatch_idle;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      epoch_active_reg <= 1'b0;
    end else if (epoch_start) begin
      epoch_active_reg <= 1'b1;
    end else if (finish) begin
      epoch_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      done_reg <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      done_reg <= finish;
      overflow_reg <= epoch_active_reg && !sweep && set_full;
    end
  end

  assign busy = epoch_active_reg;
  assign done = done_reg;
  assign overflow = overflow_reg;

endmodule
