// BP pre-decoder

module bol_bp (
    clk,
    rst_n,
    num_qubits,
    num_checks,
    beats,
    tbl_wr_valid,
    tbl_wr_sub,
    tbl_wr_index,
    tbl_wr_data,
    tbl_clear,
    tbl_clear_busy,
    chk_start,
    chk_busy,
    chk_busy_next,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry,
    start,
    iterations,
    scale,
    prior,
    reserve,
    deadline,
    elapsed,
    expired,
    live,
    soft_round,
    llr_table,
    classes,
    q2c_rd_en,
    q2c_rd_index,
    q2c_rd_data,
    tog_valid,
    tog_qubit,
    tog_checks,
    tog_check_mask,
    cor_room,
    cor_push,
    cor_beat,
    done,
    fault,
    seed_cut,
    iterations_run,
    seeded,
    iteration_start,
    class_read
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_SOFT = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Geometry
  localparam integer PROCS = BOL_BP_PROCS;
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer ALL_PORTS = PROCS * PORTS;
  localparam integer WORD_W = BOL_BP_WORD_W;
  localparam integer POST_W = BOL_BP_POST_W;
  localparam integer ROW_W = BOL_BP_ROW_W;
  localparam integer OFFSET_W = BOL_BP_PORT_OFFSET_W;
  localparam integer BEAT_W = BOL_BP_BEAT_W;
  localparam integer ROWS = MAX_QUBITS / BOL_BP_BANKS;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer SLOT_W = (MAX_QUBITS > 1) ? $clog2(MAX_QUBITS) : 1;
  localparam integer CHECKS_W = BOL_MAX_QUBIT_CHECKS * BOL_CHECK_W;

  // Iteration timing
  // The last beat's write-back lands DELAY + 3 cycles after its schedule
  // read, and its sign-change flags are registered one cycle earlier, so the
  // next iteration is decided DELAY + 3 cycles after the last read and starts
  // one cycle later.
  localparam integer DRAIN_CYCLES = BOL_BP_DELAY + 2;
  localparam integer DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam integer DRAIN_LAST_INDEX = DRAIN_CYCLES - 1;
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_LAST_INDEX[DRAIN_W-1:0];
  localparam integer ITER_COST = BOL_BP_DELAY + BOL_BP_ITER_OVERHEAD;
  localparam integer BUDGET_W = BOL_CYCLES_W + 2;
  localparam [BUDGET_W-1:0] ITER_COST_W = ITER_COST[BUDGET_W-1:0];

  // Control states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_INIT = 3'd1;
  localparam [2:0] STATE_DECIDE = 3'd2;
  localparam [2:0] STATE_ISSUE = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_SEED = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [BOL_NQ_W-1:0] num_qubits;
  // The check count is enforced by the loader on every schedule word
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_NG_W-1:0] num_checks;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BOL_BP_BEATS_W-1:0] beats;
  input wire tbl_wr_valid;
  input wire [1:0] tbl_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] tbl_wr_index;
  input wire [WORD_W-1:0] tbl_wr_data;
  input wire tbl_clear;
  output wire tbl_clear_busy;
  input wire chk_start;
  output wire chk_busy;
  output wire chk_busy_next;
  output wire chk_done;
  output wire chk_violation_valid;
  output wire [3:0] chk_violation_kind;
  output wire [3:0] chk_violation_detail;
  output wire [15:0] chk_violation_entry;
  input wire start;
  input wire [BOL_BP_ITERS_W-1:0] iterations;
  input wire [BOL_BP_SCALE_W-1:0] scale;
  input wire [BOL_BP_PRIOR_W-1:0] prior;
  input wire [BOL_CYCLES_W-1:0] reserve;
  input wire [BOL_CYCLES_W-1:0] deadline;
  input wire [BOL_CYCLES_W-1:0] elapsed;
  input wire expired;
  input wire [MAX_GENS-1:0] live;
  // The table and the classes are held by the lane for the whole run
  input wire soft_round;
  input wire [BOL_LLR_TABLE_W-1:0] llr_table;
  input wire [MAX_GENS*BOL_CLASS_W-1:0] classes;
  output wire q2c_rd_en;
  output wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  input wire [BOL_Q2C_W-1:0] q2c_rd_data;
  output wire tog_valid;
  output wire [BOL_QUBIT_W-1:0] tog_qubit;
  output wire [CHECKS_W-1:0] tog_checks;
  output wire [BOL_MAX_QUBIT_CHECKS-1:0] tog_check_mask;
  input wire [BOL_COR_ROOM_W-1:0] cor_room;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire done;
  output wire fault;
  output wire seed_cut;
  output wire [BOL_BP_ITERS_W-1:0] iterations_run;
  output wire [BOL_BP_SEEDED_W-1:0] seeded;
  output wire iteration_start;
  output wire class_read;

  // Round parameters
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg finishing;
  reg done_reg;
  reg [BOL_BP_ITERS_W-1:0] limit_reg;
  reg [BOL_BP_SCALE_W-1:0] scale_reg;
  reg [BOL_BP_PRIOR_W-1:0] prior_reg;
  reg [BEAT_W-1:0] last_beat_reg;
  reg [BUDGET_W-1:0] window_reg;
  reg [BUDGET_W-1:0] budget_reg;
  reg [BOL_BP_ITERS_W-1:0] run_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [DRAIN_W-1:0] drain_reg;
  reg issued_reg;
  reg fault_reg;
  reg seed_started_reg;

  wire store_fault;
  wire [PROCS-1:0] proc_unsatisfied;
  wire [PROCS-1:0] proc_sign_changed;
  wire seed_busy;
  wire seed_done;
  wire seed_cut_flag;
  wire [BOL_BP_SEEDED_W-1:0] seed_count;

  // Decide the next step
  wire bp_enabled = iterations != {BOL_BP_ITERS_W{1'b0}} && beats != {BOL_BP_BEATS_W{1'b0}};
  wire converged = proc_unsatisfied == {PROCS{1'b0}} && proc_sign_changed == {PROCS{1'b0}};
  wire ran_any = run_reg != {BOL_BP_ITERS_W{1'b0}};
  wire limit_reached = run_reg >= limit_reg;

  // The iteration would start next cycle at elapsed + 1, so starting is
  // allowed while elapsed + 1 <= budget.
  wire start_allowed = $signed({2'b00, elapsed}) < $signed(budget_reg);
  wire issue_last = beat_reg == last_beat_reg || store_fault;

  // A finished run returns straight to idle, so a start in the cycle of
  // done is taken.
  always @(*) begin
    state_next = state_reg;
    finishing  = 1'b0;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = bp_enabled ? STATE_INIT : STATE_IDLE;
          finishing  = !bp_enabled;
        end
      end
      STATE_INIT: begin
        state_next = STATE_DECIDE;
      end
      STATE_DECIDE: begin
        if (fault_reg) begin
          state_next = STATE_IDLE;
          finishing  = 1'b1;
        end else if (ran_any && (converged || limit_reached)) begin
          state_next = STATE_SEED;
        end else if (start_allowed) begin
          state_next = STATE_ISSUE;
        end else begin
          state_next = ran_any ? STATE_SEED : STATE_IDLE;
          finishing  = !ran_any;
        end
      end
      STATE_ISSUE: begin
        if (issue_last) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (drain_reg == DRAIN_LAST) begin
          state_next = STATE_DECIDE;
        end
      end
      STATE_SEED: begin
        if (seed_done) begin
          state_next = STATE_IDLE;
          finishing  = 1'b1;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  wire issue = state_reg == STATE_ISSUE;
  // Start the seed one cycle after the decision, to keep the deadline compare
  // off the seed's scan registers
  reg  seed_start_reg;
  wire seed_start = seed_start_reg;
  wire seed_decided = state_reg == STATE_DECIDE && state_next == STATE_SEED;
  wire init = state_reg == STATE_INIT;

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      run_reg <= {BOL_BP_ITERS_W{1'b0}};
      beat_reg <= {BEAT_W{1'b0}};
      drain_reg <= {DRAIN_W{1'b0}};
      issued_reg <= 1'b0;
      seed_start_reg <= 1'b0;
      done_reg <= 1'b0;
      fault_reg <= 1'b0;
      seed_started_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      issued_reg <= issue;
      seed_start_reg <= seed_decided;
      done_reg <= finishing;

      // Clear the results of the last round
      if (state_reg == STATE_IDLE && start) begin
        run_reg <= {BOL_BP_ITERS_W{1'b0}};
        fault_reg <= 1'b0;
        seed_started_reg <= 1'b0;
      end

      // Step through the beats, then the drain
      if (state_reg == STATE_DECIDE) begin
        beat_reg <= {BEAT_W{1'b0}};
      end else if (issue) begin
        beat_reg <= beat_reg + 1'b1;
      end
      if (state_reg == STATE_DRAIN) begin
        drain_reg <= drain_reg + 1'b1;
      end else begin
        drain_reg <= {DRAIN_W{1'b0}};
      end

      // Count an iteration once its drain ends without a fault
      if (state_reg == STATE_DRAIN && state_next == STATE_DECIDE) begin
        if (store_fault) begin
          fault_reg <= 1'b1;
        end else begin
          run_reg <= run_reg + 1'b1;
        end
      end

      if (seed_decided) begin
        seed_started_reg <= 1'b1;
      end
    end
  end

  // Latch the round's soft flag
  // A round without soft classes loads no limit, so it is the hard BP.
  reg soft_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_reg <= 1'b0;
    end else if (state_reg == STATE_IDLE && start) begin
      soft_reg <= HAS_SOFT != 0 && soft_round;
    end
  end

  // Latch the round parameters and the start budget
  // The budget is DEADLINE - RESERVE - (L + DELAY + overhead), taken over two
  // cycles to keep one subtraction per stage.
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      limit_reg <= iterations;
      scale_reg <= scale;
      prior_reg <= prior;
      last_beat_reg <= beats[BEAT_W-1:0] - 1'b1;
      window_reg <= {2'b00, deadline} - {2'b00, reserve} - {{(BUDGET_W - BOL_BP_BEATS_W) {1'b0}}, beats};
    end
    if (init) begin
      budget_reg <= window_reg - ITER_COST_W;
    end
  end

  // Arbitrate the table read ports
  // The checker owns them while BP is idle, and a commit never meets a round.
  wire idle = state_reg == STATE_IDLE;
  wire check_sched_rd_en;
  wire [BEAT_W-1:0] check_sched_rd_beat;
  wire check_place_rd_en;
  // The checker's slot port is sized for the largest build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_QUBIT_W-1:0] check_place_rd_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seed_place_rd_en;
  wire [SLOT_W-1:0] seed_place_rd_slot;
  wire sched_rd_en = issue || (idle && check_sched_rd_en);
  wire [BEAT_W-1:0] sched_rd_beat = issue ? beat_reg : check_sched_rd_beat;
  wire place_rd_en = seed_busy ? seed_place_rd_en : (idle && check_place_rd_en);
  wire [SLOT_W-1:0] place_rd_slot = seed_busy ? seed_place_rd_slot :
      check_place_rd_slot[SLOT_W-1:0];
  wire [PROCS*WORD_W-1:0] sched_rd_data;
  wire [BOL_BP_PLACE_W-1:0] place_rd_data;

  bol_bp_tables #(
      .MAX_QUBITS(MAX_QUBITS)
  ) u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (tbl_wr_valid),
      .wr_sub       (tbl_wr_sub),
      .wr_index     (tbl_wr_index),
      .wr_data      (tbl_wr_data),
      .clear        (tbl_clear),
      .clear_busy   (tbl_clear_busy),
      .sched_rd_en  (sched_rd_en),
      .sched_rd_beat(sched_rd_beat),
      .sched_rd_data(sched_rd_data),
      .place_rd_en  (place_rd_en),
      .place_rd_slot(place_rd_slot),
      .place_rd_data(place_rd_data)
  );

  // Check the tables at commit
  bol_bp_check #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (chk_start),
      .num_qubits      (num_qubits),
      .beats           (beats),
      .sched_rd_en     (check_sched_rd_en),
      .sched_rd_beat   (check_sched_rd_beat),
      .sched_rd_data   (sched_rd_data),
      .place_rd_en     (check_place_rd_en),
      .place_rd_slot   (check_place_rd_slot),
      .place_rd_data   (place_rd_data),
      .busy            (chk_busy),
      .busy_next       (chk_busy_next),
      .done            (chk_done),
      .violation_valid (chk_violation_valid),
      .violation_kind  (chk_violation_kind),
      .violation_detail(chk_violation_detail),
      .violation_entry (chk_violation_entry)
  );

  // Check processors
  wire [ALL_PORTS-1:0] port_valid;
  wire [ALL_PORTS*ROW_W-1:0] port_row;
  wire [ALL_PORTS*OFFSET_W-1:0] port_offset;
  wire [ALL_PORTS*POST_W-1:0] port_posterior;
  wire [ALL_PORTS*POST_W-1:0] write_posterior;
  wire iteration_begin = issue && beat_reg == {BEAT_W{1'b0}};
  wire first_iteration = run_reg == {BOL_BP_ITERS_W{1'b0}};
  wire [PROCS-1:0] proc_class_read;

  genvar proc;
  generate
    for (proc = 0; proc < PROCS; proc = proc + 1) begin : g_proc
      bol_bp_proc #(
          .MAX_GENS(MAX_GENS),
          .HAS_SOFT(HAS_SOFT)
      ) u_proc (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (init),
          .iteration_begin(iteration_begin),
          .first_iteration(first_iteration),
          .scale          (scale_reg),
          .live           (live),
          .soft_round     (soft_reg),
          .llr_table      (llr_table),
          .classes        (classes),
          .beat_valid     (issued_reg),
          .word           (sched_rd_data[proc*WORD_W+:WORD_W]),
          .port_valid     (port_valid[proc*PORTS+:PORTS]),
          .port_row       (port_row[proc*PORTS*ROW_W+:PORTS*ROW_W]),
          .port_offset    (port_offset[proc*PORTS*OFFSET_W+:PORTS*OFFSET_W]),
          .port_posterior (port_posterior[proc*PORTS*POST_W+:PORTS*POST_W]),
          .write_posterior(write_posterior[proc*PORTS*POST_W+:PORTS*POST_W]),
          .unsatisfied    (proc_unsatisfied[proc]),
          .sign_changed   (proc_sign_changed[proc]),
          .class_read     (proc_class_read[proc])
      );
    end
  endgenerate

  // Posterior store
  wire [  ROW_ADDR_W-1:0] sign_row;
  wire [BOL_BP_BANKS-1:0] sign_bits;

  bol_bp_store #(
      .MAX_QUBITS(MAX_QUBITS)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (init),
      .prior          (prior_reg),
      .port_valid     (port_valid),
      .port_row       (port_row),
      .port_offset    (port_offset),
      .port_posterior (port_posterior),
      .write_posterior(write_posterior),
      .fault          (store_fault),
      .sign_row       (sign_row),
      .sign_bits      (sign_bits)
  );

  // Seed
  bol_bp_seed #(
      .MAX_QUBITS(MAX_QUBITS)
  ) u_seed (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (seed_start),
      .sign_row      (sign_row),
      .sign_bits     (sign_bits),
      .place_rd_en   (seed_place_rd_en),
      .place_rd_slot (seed_place_rd_slot),
      .place_rd_data (place_rd_data),
      .q2c_rd_en     (q2c_rd_en),
      .q2c_rd_index  (q2c_rd_index),
      .q2c_rd_data   (q2c_rd_data),
      .expired       (expired),
      .cor_room      (cor_room),
      .tog_valid     (tog_valid),
      .tog_qubit     (tog_qubit),
      .tog_checks    (tog_checks),
      .tog_check_mask(tog_check_mask),
      .cor_push      (cor_push),
      .cor_beat      (cor_beat),
      .busy          (seed_busy),
      .done          (seed_done),
      .cut           (seed_cut_flag),
      .seeded        (seed_count)
  );

  // Results
  assign done = done_reg;
  assign fault = fault_reg;
  assign seed_cut = seed_started_reg && seed_cut_flag;
  assign iterations_run = run_reg;
  assign seeded = seed_started_reg ? seed_count : {BOL_BP_SEEDED_W{1'b0}};
  assign iteration_start = iteration_begin;
  assign class_read = |proc_class_read;

endmodule
