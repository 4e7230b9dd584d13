// Decode lane

module bol_lane (
    clk,
    rst_n,
    num_qubits,
    num_gens,
    num_checks,
    tbl_wr_valid,
    tbl_wr_table,
    tbl_wr_index,
    tbl_wr_data,
    tbl_clear,
    tbl_clear_busy,
    frame_clear,
    round_start,
    round_kind,
    round_window,
    round_number,
    round_params,
    round_elapsed,
    round_syndrome,
    round_buffer,
    soft_valid,
    soft_buffer,
    soft_index,
    soft_data,
    idle,
    cor_push,
    cor_beat,
    cor_kind,
    cor_room,
    ev_deadline_stop,
    bp_beats,
    ext_wr_valid,
    ext_wr_sub,
    ext_wr_index,
    ext_wr_data,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry,
    ev_bp_fault,
    walk_rd_en,
    walk_rd_row,
    walk_rd_data,
    frame_bits,
    frame_syndrome_bits,
    tog_out_valid,
    tog_out_qubits,
    tog_out_qubit_mask,
    ev_readout_limit
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer HAS_BP = 0;
  parameter integer HAS_READOUT = 0;
  parameter integer HAS_WINDOW = 1;
  parameter integer HAS_SOFT = 0;

  `include "bol_defs.vh"

  input wire clk;
  input wire rst_n;
  // The qubit count and the BP fields of the round parameters serve the BP
  // pre-decoder only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_NQ_W-1:0] num_qubits;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BOL_NG_W-1:0] num_gens;
  input wire [BOL_NG_W-1:0] num_checks;
  input wire tbl_wr_valid;
  input wire [2-1:0] tbl_wr_table;
  input wire [BOL_QUBIT_W-1:0] tbl_wr_index;
  input wire [BOL_ENTRY_W-1:0] tbl_wr_data;
  input wire tbl_clear;
  output wire tbl_clear_busy;
  input wire frame_clear;
  input wire round_start;
  input wire [2-1:0] round_kind;
  input wire round_window;
  input wire [BOL_ROUND_W-1:0] round_number;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_PARAMS_W-1:0] round_params;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BOL_CYCLES_W-1:0] round_elapsed;
  input wire [MAX_GENS-1:0] round_syndrome;
  // The round buffer and the soft port serve the class store, which only
  // builds with soft and BP
  /* verilator lint_off UNUSEDSIGNAL */
  input wire round_buffer;
  input wire soft_valid;
  input wire soft_buffer;
  input wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  input wire [BOL_AXIS_W-1:0] soft_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire idle;
  output wire cor_push;
  output wire [BOL_AXIS_W-1:0] cor_beat;
  output wire [2-1:0] cor_kind;
  input wire [BOL_COR_ROOM_W-1:0] cor_room;
  output wire ev_deadline_stop;
  // The BP table bus and schedule length are read only when BP is built
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_BP_BEATS_W-1:0] bp_beats;
  input wire ext_wr_valid;
  input wire [2-1:0] ext_wr_sub;
  input wire [BOL_TBL_EXT_INDEX_W-1:0] ext_wr_index;
  input wire [BOL_BP_WORD_W-1:0] ext_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chk_start;
  output wire chk_done;
  output wire chk_violation_valid;
  output wire [4-1:0] chk_violation_kind;
  output wire [4-1:0] chk_violation_detail;
  output wire [BOL_VREG_ENTRY_W-1:0] chk_violation_entry;
  output wire ev_bp_fault;
  input wire walk_rd_en;
  input wire [BOL_QUBIT_W-BOL_READOUT_BANK_W-1:0] walk_rd_row;
  output wire [BOL_READOUT_BANKS*BOL_Q2C_W-1:0] walk_rd_data;
  output wire [MAX_QUBITS-1:0] frame_bits;
  output wire [MAX_GENS-1:0] frame_syndrome_bits;
  output wire tog_out_valid;
  output wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_out_qubits;
  output wire [BOL_MAX_WEIGHT-1:0] tog_out_qubit_mask;
  output wire ev_readout_limit;

  // Code table ports
  wire g2q_rd_en;
  wire [BOL_GEN_W-1:0] g2q_rd_index;
  wire [BOL_G2Q_W-1:0] g2q_rd_data;
  wire [NUM_ENGINES-1:0] adj_rd_en;
  wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  wire [NUM_ENGINES*BOL_ADJ_W-1:0] adj_rd_data;
  wire c2g_rd_en;
  wire [BOL_CHECK_W-1:0] c2g_rd_index;
  wire [BOL_C2G_W-1:0] c2g_rd_data;
  // The qubit-to-check table is read by the BP seed and the readout walk
  wire q2c_rd_en;
  wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_Q2C_W-1:0] q2c_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tables_clear_busy;
  wire walk_en;

  // Tracker
  wire track_load;
  wire track_window;
  wire [MAX_GENS-1:0] score_pos;
  wire [MAX_GENS-1:0] score_neg;
  wire pos_zero;
  wire track_busy;
  // The live syndrome goes to BP alone, and the weight, window flag and
  // selected rank feed the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_GENS-1:0] live;
  wire [BOL_NG_W-1:0] pos_weight;
  wire window_on;
  wire [BOL_RANK_W-1:0] sel_rank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAX_QUBITS-1:0] frame;
  wire [MAX_GENS-1:0] frame_syndrome;

  // Collector
  wire epoch_start;
  wire epoch_first;
  wire [BOL_EPOCH_TAG_W-1:0] epoch_tag;
  wire dispatch_open;
  wire sweep_abort;
  wire sweep_busy;
  wire sweep_done;
  // The overflow pulse feeds the bound checker and the tests only
  /* verilator lint_off UNUSEDSIGNAL */
  wire collector_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire set_empty;
  wire adj_hold;
  wire live_stale;
  wire [NUM_ENGINES-1:0] sweep_adj_rd_en;
  wire [NUM_ENGINES*BOL_GEN_W-1:0] sweep_adj_rd_index;
  wire [NUM_ENGINES-1:0] disp_valid;
  wire [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen;

  // Engines
  wire [NUM_ENGINES-1:0] engine_in_valid;
  wire [NUM_ENGINES-1:0] result_valid;
  wire [NUM_ENGINES*BOL_GEN_W-1:0] result_gen;
  wire [NUM_ENGINES*BOL_EPOCH_TAG_W-1:0] result_tag;
  wire [NUM_ENGINES*BOL_RANK_W-1:0] result_rank;
  wire [NUM_ENGINES*BOL_MASK_W-1:0] result_mask;
  wire [NUM_ENGINES-1:0] upd_valid;

  // Selector
  wire sel_clear;
  wire sel_start;
  wire sel_done;
  wire sel_found;
  wire [BOL_GEN_W-1:0] sel_gen;
  wire [BOL_MASK_W-1:0] sel_mask;
  wire sel_empty;

  // Commit
  wire commit_start;
  wire [BOL_GEN_W-1:0] commit_gen;
  wire [BOL_MASK_W-1:0] commit_mask;
  wire commit_adj_rd_en;
  wire [BOL_GEN_W-1:0] commit_adj_rd_index;
  wire tog_valid;
  wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] tog_qubits;
  wire [BOL_MAX_WEIGHT-1:0] tog_qubit_mask;
  wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] tog_checks;
  wire [BOL_MAX_ADJ-1:0] tog_check_mask;
  wire commit_tog_valid;
  wire [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] commit_tog_qubits;
  wire [BOL_MAX_WEIGHT-1:0] commit_tog_qubit_mask;
  wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] commit_tog_checks;
  wire [BOL_MAX_ADJ-1:0] commit_tog_check_mask;
  wire commit_cor_push;
  wire [BOL_AXIS_W-1:0] commit_cor_beat;
  wire changed_valid;
  wire [BOL_MAX_ADJ*BOL_CHECK_W-1:0] changed_checks;
  wire [BOL_MAX_ADJ-1:0] changed_mask;
  wire commit_busy;
  wire commit_done;

  // Status
  wire status_push;
  wire [BOL_AXIS_W-1:0] status_beat;
  wire round_readout;

  // A readout runs under its own limit in place of the deadline
  wire [BOL_CYCLES_W-1:0] round_limit = round_kind == BOL_ROUND_READOUT ?
      round_params[BOL_PRM_READOUT_LIMIT_LSB+:BOL_CYCLES_W] :
      round_params[BOL_PRM_DEADLINE_LSB+:BOL_CYCLES_W];

  // BP pre-decoder and its seed
  // The deadline counter and the start pulse go unread without BP, and the
  // iteration start is a probe for the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_CYCLES_W-1:0] elapsed;
  wire expired;
  wire bp_start;
  wire bp_iteration_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire round_bp_on;
  wire bp_busy;
  wire bp_busy_next;
  wire bp_done;
  wire bp_fault;
  wire bp_seed_cut;
  wire [BOL_BP_ITERS_W-1:0] bp_iterations_run;
  wire [BOL_BP_SEEDED_W-1:0] bp_seeded;
  wire bp_tog_valid;
  wire [BOL_QUBIT_W-1:0] bp_tog_qubit;
  wire [BOL_MAX_QUBIT_CHECKS*BOL_CHECK_W-1:0] bp_tog_checks;
  wire [BOL_MAX_QUBIT_CHECKS-1:0] bp_tog_check_mask;
  wire bp_cor_push;
  wire [BOL_AXIS_W-1:0] bp_cor_beat;

  // Soft round and class store
  // The copy's busy flag and BP's class read feed the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire soft_round;
  wire class_read;
  wire class_copy_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Code tables
  bol_code_tables #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_code_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_wr_valid),
      .wr_table    (tbl_wr_table),
      .wr_index    (tbl_wr_index),
      .wr_data     (tbl_wr_data),
      .clear       (tbl_clear),
      .clear_busy  (tables_clear_busy),
      .g2q_rd_en   (g2q_rd_en),
      .g2q_rd_index(g2q_rd_index),
      .g2q_rd_data (g2q_rd_data),
      .adj_rd_en   (adj_rd_en),
      .adj_rd_index(adj_rd_index),
      .adj_rd_data (adj_rd_data),
      .c2g_rd_en   (c2g_rd_en),
      .c2g_rd_index(c2g_rd_index),
      .c2g_rd_data (c2g_rd_data),
      .q2c_rd_en   (q2c_rd_en),
      .q2c_rd_index(q2c_rd_index),
      .q2c_rd_data (q2c_rd_data),
      .walk_rd_en  (walk_en),
      .walk_rd_row (walk_rd_row),
      .walk_rd_data(walk_rd_data)
  );

  // Keep the walk port shut in a build without the readout decoder
  assign walk_en  = HAS_READOUT != 0 && walk_rd_en;

  // Give the commit's adjacency read priority on port 0
  // The collector issues no read while adj_hold is high, which also covers
  // the cycles before the commit's toggle reaches live.
  assign adj_hold = live_stale || commit_adj_rd_en;

  generate
    if (NUM_ENGINES > 1) begin : g_adj_shared
      assign adj_rd_en = {sweep_adj_rd_en[NUM_ENGINES-1:1], commit_adj_rd_en || sweep_adj_rd_en[0]};
      assign adj_rd_index = {
        sweep_adj_rd_index[NUM_ENGINES*BOL_GEN_W-1:BOL_GEN_W],
        commit_adj_rd_en ? commit_adj_rd_index : sweep_adj_rd_index[BOL_GEN_W-1:0]
      };
    end else begin : g_adj_single
      assign adj_rd_en = commit_adj_rd_en || sweep_adj_rd_en;
      assign adj_rd_index = commit_adj_rd_en ? commit_adj_rd_index : sweep_adj_rd_index;
    end
  endgenerate

  // Take two layers for a decoded round only
  // A readout is decoded on its own layer whatever the round carries.
  assign track_window = HAS_WINDOW != 0 && round_window && round_kind == BOL_ROUND_DECODE;

  // Frame and syndrome tracker
  bol_tracker #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS),
      .HAS_WINDOW(HAS_WINDOW)
  ) u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_clear   (frame_clear),
      .round_load    (track_load),
      .round_window  (track_window),
      .measured      (round_syndrome),
      .tog_valid     (tog_valid),
      .tog_qubits    (tog_qubits),
      .tog_qubit_mask(tog_qubit_mask),
      .tog_checks    (tog_checks),
      .tog_check_mask(tog_check_mask),
      .live          (live),
      .score_pos     (score_pos),
      .score_neg     (score_neg),
      .pos_weight    (pos_weight),
      .pos_zero      (pos_zero),
      .window_on     (window_on),
      .busy          (track_busy),
      .frame         (frame),
      .frame_syndrome(frame_syndrome)
  );

  // Candidate collector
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
      .abort         (sweep_abort),
      .live          (score_pos),
      .changed_valid (changed_valid),
      .changed_checks(changed_checks),
      .changed_mask  (changed_mask),
      .c2g_rd_en     (c2g_rd_en),
      .c2g_rd_index  (c2g_rd_index),
      .c2g_rd_data   (c2g_rd_data),
      .adj_hold      (adj_hold),
      .adj_rd_en     (sweep_adj_rd_en),
      .adj_rd_index  (sweep_adj_rd_index),
      .disp_valid    (disp_valid),
      .disp_gen      (disp_gen),
      .busy          (sweep_busy),
      .done          (sweep_done),
      .overflow      (collector_overflow),
      .set_empty     (set_empty)
  );

  // Scoring engines
  assign engine_in_valid = disp_valid & {NUM_ENGINES{dispatch_open}};

  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_engine
      bol_score_engine #(
          .MAX_GENS  (MAX_GENS),
          .HAS_WINDOW(HAS_WINDOW)
      ) u_score_engine (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (engine_in_valid[engine]),
          .in_gen   (disp_gen[engine*BOL_GEN_W+:BOL_GEN_W]),
          .in_tag   (epoch_tag),
          .in_adj   (adj_rd_data[engine*BOL_ADJ_W+:BOL_ADJ_W]),
          .score_pos(score_pos),
          .score_neg(score_neg),
          .out_valid(result_valid[engine]),
          .out_gen  (result_gen[engine*BOL_GEN_W+:BOL_GEN_W]),
          .out_tag  (result_tag[engine*BOL_EPOCH_TAG_W+:BOL_EPOCH_TAG_W]),
          .out_rank (result_rank[engine*BOL_RANK_W+:BOL_RANK_W]),
          .out_mask (result_mask[engine*BOL_MASK_W+:BOL_MASK_W])
      );

      // Drop results of an abandoned epoch
      assign upd_valid[engine] = result_valid[engine] &&
          result_tag[engine*BOL_EPOCH_TAG_W+:BOL_EPOCH_TAG_W] == epoch_tag;
    end
  endgenerate

  // Best-candidate selector
  bol_selector #(
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_selector (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sel_clear),
      .upd_valid(upd_valid),
      .upd_gen  (result_gen),
      .upd_rank (result_rank),
      .upd_mask (result_mask),
      .sel_start(sel_start),
      .sel_done (sel_done),
      .sel_found(sel_found),
      .sel_gen  (sel_gen),
      .sel_rank (sel_rank),
      .sel_mask (sel_mask),
      .empty    (sel_empty)
  );

  // Flip commit
  bol_commit #(
      .MAX_QUBITS(MAX_QUBITS),
      .MAX_GENS  (MAX_GENS)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (commit_start),
      .start_gen     (commit_gen),
      .start_mask    (commit_mask),
      .g2q_rd_en     (g2q_rd_en),
      .g2q_rd_index  (g2q_rd_index),
      .g2q_rd_data   (g2q_rd_data),
      .adj_rd_en     (commit_adj_rd_en),
      .adj_rd_index  (commit_adj_rd_index),
      .adj_rd_data   (adj_rd_data[BOL_ADJ_W-1:0]),
      .tog_valid     (commit_tog_valid),
      .tog_qubits    (commit_tog_qubits),
      .tog_qubit_mask(commit_tog_qubit_mask),
      .tog_checks    (commit_tog_checks),
      .tog_check_mask(commit_tog_check_mask),
      .cor_push      (commit_cor_push),
      .cor_beat      (commit_cor_beat),
      .changed_valid (changed_valid),
      .changed_checks(changed_checks),
      .changed_mask  (changed_mask),
      .busy          (commit_busy),
      .done          (commit_done)
  );

  // Round sequencing and termination
  bol_term_ctrl #(
      .NUM_ENGINES(NUM_ENGINES),
      .HAS_BP     (HAS_BP)
  ) u_term_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .round_start     (round_start),
      .round_kind      (round_kind),
      .round_number    (round_number),
      .round_flip_cap  (round_params[BOL_PRM_FLIP_CAP_LSB+:BOL_FLIPS_W]),
      .round_deadline  (round_limit),
      .round_elapsed   (round_elapsed),
      .idle            (idle),
      .track_load      (track_load),
      .track_busy      (track_busy),
      .track_zero      (pos_zero),
      .epoch_start     (epoch_start),
      .epoch_first     (epoch_first),
      .epoch_tag       (epoch_tag),
      .dispatch_open   (dispatch_open),
      .sweep_abort     (sweep_abort),
      .sweep_busy      (sweep_busy),
      .sweep_done      (sweep_done),
      .disp_valid      (disp_valid),
      .result_valid    (result_valid),
      .sel_clear       (sel_clear),
      .sel_start       (sel_start),
      .sel_done        (sel_done),
      .sel_found       (sel_found),
      .sel_gen         (sel_gen),
      .sel_mask        (sel_mask),
      .sel_empty       (sel_empty),
      .set_empty       (set_empty),
      .commit_start    (commit_start),
      .commit_gen      (commit_gen),
      .commit_mask     (commit_mask),
      .adj_hold        (live_stale),
      .commit_tog_valid(commit_tog_valid),
      .commit_busy     (commit_busy),
      .commit_done     (commit_done),
      .cor_room        (cor_room),
      .status_push     (status_push),
      .status_beat     (status_beat),
      .ev_deadline_stop(ev_deadline_stop),
      .ev_readout_limit(ev_readout_limit),
      .round_readout   (round_readout),
      .round_bp_on     (round_bp_on),
      .elapsed         (elapsed),
      .expired         (expired),
      .bp_busy         (bp_busy),
      .bp_busy_next    (bp_busy_next),
      .bp_start        (bp_start),
      .bp_done         (bp_done),
      .bp_fault        (bp_fault),
      .bp_seed_cut     (bp_seed_cut),
      .bp_iterations   (bp_iterations_run),
      .bp_seeded       (bp_seeded),
      .ev_bp_fault     (ev_bp_fault)
  );

  // Merge correction and status beats
  // The seed pushes only while the commit and the status are quiet.
  wire [BOL_AXIS_W-1:0] correction_beat = bp_cor_push ? bp_cor_beat : commit_cor_beat;

  assign cor_push = commit_cor_push | status_push | bp_cor_push;
  assign cor_beat = status_push ? status_beat : correction_beat;
  assign cor_kind = !status_push ? BOL_BEAT_CORRECTION :
      round_readout ? BOL_BEAT_STATUS_READOUT : BOL_BEAT_STATUS;

  // Share the tracker toggle port between the seed and the commit
  // A seeded qubit takes support slot 0 and the first eight check slots.
  localparam integer SEED_QUBIT_PAD_W = (BOL_MAX_WEIGHT - 1) * BOL_QUBIT_W;
  localparam integer SEED_CHECK_PAD_W = (BOL_MAX_ADJ - BOL_MAX_QUBIT_CHECKS) * BOL_CHECK_W;
  localparam integer SEED_MASK_PAD_W = BOL_MAX_ADJ - BOL_MAX_QUBIT_CHECKS;

  assign tog_valid = commit_tog_valid | bp_tog_valid;
  assign tog_qubits = bp_tog_valid ? {{SEED_QUBIT_PAD_W{1'b0}}, bp_tog_qubit} : commit_tog_qubits;
  assign tog_qubit_mask = bp_tog_valid ?
      {{(BOL_MAX_WEIGHT - 1) {1'b0}}, 1'b1} : commit_tog_qubit_mask;
  assign tog_checks = bp_tog_valid ? {{SEED_CHECK_PAD_W{1'b0}}, bp_tog_checks} : commit_tog_checks;
  assign tog_check_mask = bp_tog_valid ?
      {{SEED_MASK_PAD_W{1'b0}}, bp_tog_check_mask} : commit_tog_check_mask;

  // Frame state and toggles for the readout decoder
  assign frame_bits = frame;
  assign frame_syndrome_bits = frame_syndrome;
  assign tog_out_valid = tog_valid;
  assign tog_out_qubits = tog_qubits;
  assign tog_out_qubit_mask = tog_qubit_mask;

  // BP pre-decoder
  generate
    if (HAS_BP != 0) begin : g_bp
      reg [BOL_BP_ITERS_W-1:0] iterations_reg;
      reg [BOL_BP_SCALE_W-1:0] scale_reg;
      reg [BOL_BP_PRIOR_W-1:0] prior_reg;
      reg [BOL_CYCLES_W-1:0] reserve_reg;
      reg [BOL_CYCLES_W-1:0] deadline_reg;
      reg active_reg;
      wire bp_clear_busy;
      wire check_busy;
      wire check_busy_next;
      wire [BOL_LLR_TABLE_W-1:0] llr_table;
      wire [MAX_GENS*BOL_CLASS_W-1:0] classes;

      // Keep at least the guard in reserve
      // An iteration that ends inside the guard would leave the status beat
      // too little time to reach the port by the deadline.
      localparam [BOL_CYCLES_W-1:0] RESERVE_MIN = BOL_DEADLINE_GUARD[BOL_CYCLES_W-1:0];
      wire [BOL_CYCLES_W-1:0] round_reserve = round_params[BOL_PRM_BP_RESERVE_LSB+:BOL_CYCLES_W];

      // Hold the round's BP fields until BP starts
      always @(posedge clk) begin
        if (round_start && idle) begin
          iterations_reg <= round_params[BOL_PRM_BP_ITERS_LSB+:BOL_BP_ITERS_W];
          scale_reg <= round_params[BOL_PRM_BP_SCALE_LSB+:BOL_BP_SCALE_W];
          prior_reg <= round_params[BOL_PRM_BP_PRIOR_LSB+:BOL_BP_PRIOR_W];
          reserve_reg <= round_reserve < RESERVE_MIN ? RESERVE_MIN : round_reserve;
          deadline_reg <= round_limit;
        end
      end

      // Hold the soft flag and table, and the round's classes
      // A readout or any other round kind is decoded with hard messages and
      // copies no class.
      if (HAS_SOFT != 0) begin : g_soft
        reg soft_round_reg;
        reg [BOL_LLR_TABLE_W-1:0] llr_table_reg;
        wire round_soft = round_params[BOL_PRM_SOFT_BIT] && round_kind == BOL_ROUND_DECODE;

        always @(posedge clk) begin
          if (!rst_n) begin
            soft_round_reg <= 1'b0;
          end else if (round_start && idle) begin
            soft_round_reg <= round_soft;
          end
        end

        always @(posedge clk) begin
          if (round_start && idle) begin
            llr_table_reg <= round_params[BOL_PRM_LLR_LSB+:BOL_LLR_TABLE_W];
          end
        end

        bol_class_store #(
            .MAX_GENS(MAX_GENS)
        ) u_class_store (
            .clk        (clk),
            .rst_n      (rst_n),
            .soft_valid (soft_valid),
            .soft_buffer(soft_buffer),
            .soft_index (soft_index),
            .soft_data  (soft_data),
            .copy_start (round_start && idle && round_soft),
            .copy_buffer(round_buffer),
            .copy_busy  (class_copy_busy),
            .classes    (classes)
        );

        assign soft_round = soft_round_reg;
        assign llr_table  = llr_table_reg;
      end else begin : g_hard
        assign soft_round = 1'b0;
        assign llr_table = {BOL_LLR_TABLE_W{1'b0}};
        assign classes = {(MAX_GENS * BOL_CLASS_W) {1'b0}};
        assign class_copy_busy = 1'b0;
      end

      // Track a run from start to done
      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg <= 1'b0;
        end else if (bp_start) begin
          active_reg <= 1'b1;
        end else if (bp_done) begin
          active_reg <= 1'b0;
        end
      end

      // Run BP on the newer layer at either W
      // At W = 2 it failed fewer shots in the window study than the checks
      // of score +1, and its seed still toggles both layers.
      bol_bp #(
          .MAX_QUBITS(MAX_QUBITS),
          .MAX_GENS  (MAX_GENS),
          .HAS_SOFT  (HAS_SOFT)
      ) u_bp (
          .clk                 (clk),
          .rst_n               (rst_n),
          .num_qubits          (num_qubits),
          .num_checks          (num_checks),
          .beats               (bp_beats),
          .tbl_wr_valid        (ext_wr_valid),
          .tbl_wr_sub          (ext_wr_sub),
          .tbl_wr_index        (ext_wr_index),
          .tbl_wr_data         (ext_wr_data),
          .tbl_clear           (tbl_clear),
          .tbl_clear_busy      (bp_clear_busy),
          .chk_start           (chk_start),
          .chk_busy            (check_busy),
          .chk_busy_next       (check_busy_next),
          .chk_done            (chk_done),
          .chk_violation_valid (chk_violation_valid),
          .chk_violation_kind  (chk_violation_kind),
          .chk_violation_detail(chk_violation_detail),
          .chk_violation_entry (chk_violation_entry),
          .start               (bp_start),
          .iterations          (iterations_reg),
          .scale               (scale_reg),
          .prior               (prior_reg),
          .reserve             (reserve_reg),
          .deadline            (deadline_reg),
          .elapsed             (elapsed),
          .expired             (expired),
          .live                (live),
          .soft_round          (soft_round),
          .llr_table           (llr_table),
          .classes             (classes),
          .q2c_rd_en           (q2c_rd_en),
          .q2c_rd_index        (q2c_rd_index),
          .q2c_rd_data         (q2c_rd_data),
          .tog_valid           (bp_tog_valid),
          .tog_qubit           (bp_tog_qubit),
          .tog_checks          (bp_tog_checks),
          .tog_check_mask      (bp_tog_check_mask),
          .cor_room            (cor_room),
          .cor_push            (bp_cor_push),
          .cor_beat            (bp_cor_beat),
          .done                (bp_done),
          .fault               (bp_fault),
          .seed_cut            (bp_seed_cut),
          .iterations_run      (bp_iterations_run),
          .seeded              (bp_seeded),
          .iteration_start     (bp_iteration_start),
          .class_read          (class_read)
      );

      assign round_bp_on =
          round_params[BOL_PRM_BP_ITERS_LSB+:BOL_BP_ITERS_W] != {BOL_BP_ITERS_W{1'b0}} &&
          bp_beats != {BOL_BP_BEATS_W{1'b0}};
      assign bp_busy = active_reg | check_busy;
      // The same flag in the next cycle, for the lane's idle register: the
      // table check starts between rounds, at a code load's commit
      assign bp_busy_next = bp_start | (active_reg & ~bp_done) | check_busy_next;
      assign tbl_clear_busy = tables_clear_busy | bp_clear_busy;
    end else begin : g_no_bp
      // Answer the commit check at once with no violation
      assign chk_done = chk_start;
      assign chk_violation_valid = 1'b0;
      assign chk_violation_kind = 4'd0;
      assign chk_violation_detail = 4'd0;
      assign chk_violation_entry = {BOL_VREG_ENTRY_W{1'b0}};
      assign q2c_rd_en = 1'b0;
      assign q2c_rd_index = {BOL_QUBIT_W{1'b0}};
      assign round_bp_on = 1'b0;
      assign bp_busy = 1'b0;
      assign bp_busy_next = 1'b0;
      assign bp_done = 1'b0;
      assign bp_fault = 1'b0;
      assign bp_seed_cut = 1'b0;
      assign bp_iterations_run = {BOL_BP_ITERS_W{1'b0}};
      assign bp_seeded = {BOL_BP_SEEDED_W{1'b0}};
      assign bp_iteration_start = 1'b0;
      assign bp_tog_valid = 1'b0;
      assign bp_tog_qubit = {BOL_QUBIT_W{1'b0}};
      assign bp_tog_checks = {(BOL_MAX_QUBIT_CHECKS * BOL_CHECK_W) {1'b0}};
      assign bp_tog_check_mask = {BOL_MAX_QUBIT_CHECKS{1'b0}};
      assign bp_cor_push = 1'b0;
      assign bp_cor_beat = {BOL_AXIS_W{1'b0}};
      assign tbl_clear_busy = tables_clear_busy;
      assign soft_round = 1'b0;
      assign class_read = 1'b0;
      assign class_copy_busy = 1'b0;
    end
  endgenerate

endmodule
