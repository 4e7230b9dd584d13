// BP table commit check

module bol_bp_check (
    clk,
    rst_n,
    start,
    num_qubits,
    beats,
    sched_rd_en,
    sched_rd_beat,
    sched_rd_data,
    place_rd_en,
    place_rd_slot,
    place_rd_data,
    busy,
    busy_next,
    done,
    violation_valid,
    violation_kind,
    violation_detail,
    violation_entry
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_BP_BEATS_W-1:0] beats;
  output wire sched_rd_en;
  output wire [BOL_BP_BEAT_W-1:0] sched_rd_beat;
  // Row and check fields are checked as the words arrive, so only the port
  // valid bits, bank offsets and flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_BP_PROCS*BOL_BP_WORD_W-1:0] sched_rd_data;
  input wire [BOL_BP_PLACE_W-1:0] place_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire place_rd_en;
  output wire [BOL_QUBIT_W-1:0] place_rd_slot;
  output wire busy;
  output wire busy_next;
  output wire done;
  output wire violation_valid;
  output wire [3:0] violation_kind;
  output wire [3:0] violation_detail;
  output wire [BOL_VREG_ENTRY_W-1:0] violation_entry;

  // Walk states
  localparam [2:0] WALK_IDLE = 3'd0;
  localparam [2:0] WALK_PLACE = 3'd1;
  localparam [2:0] WALK_MISSING = 3'd2;
  localparam [2:0] WALK_SCHED = 3'd3;
  localparam [2:0] WALK_REPORT = 3'd4;

  // Placed-qubit map, scanned in chunks for the lowest missing qubit
  localparam integer CHUNK_W = 64;
  localparam integer CHUNK_LOG2 = 6;
  localparam integer CHUNKS = (MAX_QUBITS + CHUNK_W - 1) / CHUNK_W;
  localparam integer MAP_BITS = CHUNKS * CHUNK_W;
  localparam integer MAP_INDEX_W = $clog2(MAP_BITS);
  localparam integer CHUNK_INDEX_W = BOL_QUBIT_W - CHUNK_LOG2;
  localparam integer CHUNK_LAST = CHUNKS - 1;
  localparam integer LIMIT_HI_W = BOL_NQ_W - CHUNK_LOG2;
  localparam integer SLOT_LAST = MAX_QUBITS - 1;
  localparam [BOL_QUBIT_W-1:0] SLOT_END = SLOT_LAST[BOL_QUBIT_W-1:0];
  localparam [CHUNK_INDEX_W-1:0] CHUNK_END = CHUNK_LAST[CHUNK_INDEX_W-1:0];

  // Per-processor schedule state
  localparam integer PROCS = BOL_BP_PROCS;
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer EDGES_W = 4;
  localparam integer AGE_W = 3;
  localparam integer PROC_CHECKS = bol_bp_proc_checks(MAX_GENS);
  localparam integer CHECKS_W = $clog2(PROC_CHECKS + 1);
  localparam integer COUNT_W = 3;
  localparam integer OFFSET_W = BOL_BP_PORT_OFFSET_W;
  localparam integer SUMMARY_W = 7;
  localparam [EDGES_W-1:0] EDGES_LIMIT = BOL_BP_MAX_EDGES[EDGES_W-1:0];
  localparam [AGE_W-1:0] AGE_LIMIT = BOL_BP_SPAN[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [CHECKS_W-1:0] CHECKS_LIMIT = PROC_CHECKS[CHECKS_W-1:0];
  localparam integer ENTRY_W = BOL_BP_PROC_W + BOL_BP_BEAT_W;
  localparam integer RULES = {28'd0, BOL_SCHED_OPEN_END} + 1;

  // Walk control
  reg [2:0] state_reg;
  reg [BOL_BP_BEATS_W-1:0] beats_reg;
  reg [BOL_QUBIT_W-1:0] slot_reg;
  reg [CHUNK_INDEX_W-1:0] chunk_reg;
  reg [BOL_BP_BEAT_W-1:0] beat_reg;
  reg issue_done_reg;

  // Result
  reg done_reg;
  reg found_reg;
  reg [3:0] kind_reg;
  reg [3:0] detail_reg;
  reg [BOL_VREG_ENTRY_W-1:0] entry_reg;

  // Placement pipeline
  reg place_data_valid_reg;
  reg place_data_last_reg;
  reg [BOL_QUBIT_W-1:0] place_data_slot_reg;
  reg r1_valid_reg;
  reg r1_last_reg;
  reg r1_placed_reg;
  reg [BOL_QUBIT_W-1:0] r1_qubit_reg;
  reg [BOL_QUBIT_W-1:0] r1_slot_reg;
  reg r2_valid_reg;
  reg r2_last_reg;
  reg r2_placed_reg;
  reg r2_ahead_reg;
  reg [BOL_QUBIT_W-1:0] r2_qubit_reg;
  reg [BOL_QUBIT_W-1:0] r2_slot_reg;
  reg [CHUNK_W-1:0] r2_word_reg;
  reg [MAP_BITS-1:0] placed_reg;

  // Missing-qubit pipeline
  reg m1_valid_reg;
  reg m1_last_reg;
  reg [CHUNK_INDEX_W-1:0] m1_chunk_reg;
  reg [CHUNK_W-1:0] m1_missing_reg;

  // Schedule pipeline
  reg sched_data_valid_reg;
  reg sched_data_last_reg;
  reg [BOL_BP_BEAT_W-1:0] sched_data_beat_reg;
  reg s1_valid_reg;
  reg s1_last_reg;
  reg [BOL_BP_BEAT_W-1:0] s1_beat_reg;
  reg [PROCS*PORTS-1:0] s1_port_valid_reg;
  reg [PROCS*PORTS*OFFSET_W-1:0] s1_offset_reg;
  reg [PROCS-1:0] s1_first_reg;
  reg [PROCS-1:0] s1_last_flag_reg;
  reg s2_valid_reg;
  reg s2_last_reg;
  reg [BOL_BP_BEAT_W-1:0] s2_beat_reg;
  reg [PROCS*SUMMARY_W-1:0] s2_summary_reg;
  reg s3_valid_reg;
  reg s3_last_reg;
  reg [BOL_BP_BEAT_W-1:0] s3_beat_reg;
  reg [PROCS-1:0] s3_flag_reg;
  reg [PROCS*4-1:0] s3_detail_reg;
  reg [PROCS-1:0] open_reg;
  reg [PROCS*EDGES_W-1:0] edges_reg;
  reg [PROCS*AGE_W-1:0] age_reg;
  reg [PROCS*CHECKS_W-1:0] checks_reg;

  wire walking = state_reg != WALK_IDLE;
  wire place_issue = (state_reg == WALK_PLACE) && !issue_done_reg;
  wire sched_issue = (state_reg == WALK_SCHED) && !issue_done_reg;
  wire sched_issue_last = {1'b0, beat_reg} == beats_reg - 1'b1;
  wire beats_zero = beats == {BOL_BP_BEATS_W{1'b0}};

  assign place_rd_en   = place_issue;
  assign place_rd_slot = slot_reg;
  assign sched_rd_en   = sched_issue;
  assign sched_rd_beat = beat_reg;

  // Capture placement read data
  wire [BOL_QUBIT_W-1:0] place_qubit = place_rd_data[0+:BOL_QUBIT_W];
  wire place_valid = place_rd_data[BOL_BP_PLACE_VALID_BIT];
  wire place_in_range = {1'b0, place_qubit} < num_qubits;

  // Read map word of the qubit in r1
  wire [CHUNK_INDEX_W-1:0] r1_chunk = r1_qubit_reg[BOL_QUBIT_W-1:CHUNK_LOG2];
  reg [CHUNK_W-1:0] r1_word;
  integer word_chunk;
  always @* begin
    r1_word = {CHUNK_W{1'b0}};
    for (word_chunk = 0; word_chunk < CHUNKS; word_chunk = word_chunk + 1) begin
      if (r1_chunk == word_chunk[CHUNK_INDEX_W-1:0]) begin
        r1_word = placed_reg[CHUNK_W*word_chunk+:CHUNK_W];
      end
    end
  end

  // Test r2 qubit against the map and the slot ahead
  wire r2_map_hit = r2_word_reg[r2_qubit_reg[CHUNK_LOG2-1:0]];
  wire r2_duplicate = r2_valid_reg && r2_placed_reg && (r2_map_hit || r2_ahead_reg);
  wire [MAP_INDEX_W-1:0] r2_map_index = r2_qubit_reg[MAP_INDEX_W-1:0];

  // Find missing qubits of a chunk
  function [CHUNK_W-1:0] below_limit;
    input [BOL_NQ_W-1:0] limit;
    input [CHUNK_INDEX_W-1:0] chunk;
    reg [LIMIT_HI_W-1:0] chunk_wide;
    integer bit_index;
    begin
      chunk_wide = {{(LIMIT_HI_W - CHUNK_INDEX_W) {1'b0}}, chunk};
      for (bit_index = 0; bit_index < CHUNK_W; bit_index = bit_index + 1) begin
        below_limit[bit_index] = (chunk_wide < limit[BOL_NQ_W-1:CHUNK_LOG2]) ||
            ((chunk_wide == limit[BOL_NQ_W-1:CHUNK_LOG2]) &&
             (bit_index < limit[CHUNK_LOG2-1:0]));
      end
    end
  endfunction

  reg [CHUNK_W-1:0] chunk_word;
  integer missing_chunk;
  always @* begin
    chunk_word = {CHUNK_W{1'b1}};
    for (missing_chunk = 0; missing_chunk < CHUNKS; missing_chunk = missing_chunk + 1) begin
      if (chunk_reg == missing_chunk[CHUNK_INDEX_W-1:0]) begin
        chunk_word = placed_reg[CHUNK_W*missing_chunk+:CHUNK_W];
      end
    end
  end

  wire [CHUNK_W-1:0] chunk_missing = ~chunk_word & below_limit(num_qubits, chunk_reg);

  // Pick lowest missing bit
  reg [CHUNK_LOG2-1:0] m1_lowest;
  integer lowest_bit;
  always @* begin
    m1_lowest = {CHUNK_LOG2{1'b0}};
    for (lowest_bit = CHUNK_W - 1; lowest_bit >= 0; lowest_bit = lowest_bit - 1) begin
      if (m1_missing_reg[lowest_bit]) begin
        m1_lowest = lowest_bit[CHUNK_LOG2-1:0];
      end
    end
  end

  wire m1_found = m1_valid_reg && (|m1_missing_reg);

  // Split schedule words into ports and flags
  reg [PROCS*PORTS-1:0] word_port_valid;
  reg [PROCS*PORTS*OFFSET_W-1:0] word_offset;
  reg [PROCS-1:0] word_first;
  reg [PROCS-1:0] word_last;
  integer split_proc;
  integer split_port;
  always @* begin
    for (split_proc = 0; split_proc < PROCS; split_proc = split_proc + 1) begin
      for (split_port = 0; split_port < PORTS; split_port = split_port + 1) begin
        word_port_valid[PORTS*split_proc+split_port] =
            sched_rd_data[BOL_BP_WORD_W*split_proc+BOL_BP_PORT_FIELD_W*split_port+
                          BOL_BP_PORT_VALID_BIT];
        word_offset[OFFSET_W*(PORTS*split_proc+split_port)+:OFFSET_W] =
            sched_rd_data[BOL_BP_WORD_W*split_proc+BOL_BP_PORT_FIELD_W*split_port+:OFFSET_W];
      end
      word_first[split_proc] = sched_rd_data[BOL_BP_WORD_W*split_proc+BOL_BP_FIRST_BIT];
      word_last[split_proc]  = sched_rd_data[BOL_BP_WORD_W*split_proc+BOL_BP_LAST_BIT];
    end
  end

  // Compare banks of every processor pair on each port
  // A conflict is charged to the higher processor of the pair, so each
  // processor compares only against the processors below it.
  reg [PROCS*SUMMARY_W-1:0] summary;
  reg [PROCS*PORTS-1:0] port_conflict;
  reg [COUNT_W-1:0] port_count;
  integer pair_proc;
  integer pair_lower;
  integer pair_port;
  always @* begin
    port_conflict = {PROCS * PORTS{1'b0}};
    for (pair_proc = 1; pair_proc < PROCS; pair_proc = pair_proc + 1) begin
      for (pair_port = 0; pair_port < PORTS; pair_port = pair_port + 1) begin
        for (pair_lower = 0; pair_lower < pair_proc; pair_lower = pair_lower + 1) begin
          if (s1_port_valid_reg[PORTS*pair_proc+pair_port] &&
              s1_port_valid_reg[PORTS*pair_lower+pair_port] &&
              (s1_offset_reg[OFFSET_W*(PORTS*pair_proc+pair_port)+:OFFSET_W] ==
               s1_offset_reg[OFFSET_W*(PORTS*pair_lower+pair_port)+:OFFSET_W])) begin
            port_conflict[PORTS*pair_proc+pair_port] = 1'b1;
          end
        end
      end
    end

    for (pair_proc = 0; pair_proc < PROCS; pair_proc = pair_proc + 1) begin
      port_count = {COUNT_W{1'b0}};
      for (pair_port = 0; pair_port < PORTS; pair_port = pair_port + 1) begin
        port_count = port_count +
            {{(COUNT_W - 1) {1'b0}}, s1_port_valid_reg[PORTS*pair_proc+pair_port]};
      end
      summary[SUMMARY_W*pair_proc+:SUMMARY_W] = {
        |port_conflict[PORTS*pair_proc+:PORTS],
        |s1_port_valid_reg[PORTS*pair_proc+:PORTS],
        port_count,
        s1_first_reg[pair_proc],
        s1_last_flag_reg[pair_proc]
      };
    end
  end

  // Apply one beat to each processor's check state
  reg [PROCS-1:0] beat_flag;
  reg [PROCS*4-1:0] beat_detail;
  reg [PROCS-1:0] open_next;
  reg [PROCS*EDGES_W-1:0] edges_next;
  reg [PROCS*AGE_W-1:0] age_next;
  reg [PROCS*CHECKS_W-1:0] checks_next;
  reg [RULES-1:0] rule;
  reg summary_conflict;
  reg summary_any;
  reg [COUNT_W-1:0] summary_count;
  reg summary_first;
  reg summary_last;
  reg proc_open;
  reg in_check;
  reg [EDGES_W-1:0] edges_sum;
  reg [AGE_W-1:0] age_now;
  reg [CHECKS_W-1:0] proc_checks;
  integer beat_proc;
  integer rule_index;
  always @* begin
    open_next   = open_reg;
    edges_next  = edges_reg;
    age_next    = age_reg;
    checks_next = checks_reg;
    for (beat_proc = 0; beat_proc < PROCS; beat_proc = beat_proc + 1) begin
      {summary_conflict, summary_any, summary_count, summary_first, summary_last} =
          s2_summary_reg[SUMMARY_W*beat_proc+:SUMMARY_W];
      proc_open = open_reg[beat_proc];
      proc_checks = checks_reg[CHECKS_W*beat_proc+:CHECKS_W];
      in_check = proc_open || summary_first;
      edges_sum = (summary_first ? {EDGES_W{1'b0}} : edges_reg[EDGES_W*beat_proc+:EDGES_W]) +
          {{(EDGES_W - COUNT_W) {1'b0}}, summary_count};
      age_now = age_reg[AGE_W*beat_proc+:AGE_W];
      if (summary_first) begin
        age_now = {AGE_W{1'b0}};
      end else if (age_now != AGE_MAX) begin
        age_now = age_now + 1'b1;
      end

      rule = {RULES{1'b0}};
      rule[BOL_SCHED_BANK] = summary_conflict;
      rule[BOL_SCHED_OUTSIDE] = summary_any && !in_check;
      rule[BOL_SCHED_FIRST_OPEN] = summary_first && proc_open;
      rule[BOL_SCHED_LAST_CLOSED] = summary_last && !in_check;
      rule[BOL_SCHED_SPAN] = summary_any && proc_open && !summary_first && (age_now > AGE_LIMIT);
      rule[BOL_SCHED_EDGES] = in_check && (edges_sum > EDGES_LIMIT);
      rule[BOL_SCHED_CHECKS] = summary_first && (proc_checks >= CHECKS_LIMIT);
      rule[BOL_SCHED_EMPTY] = summary_last && in_check && (edges_sum == {EDGES_W{1'b0}});
      rule[BOL_SCHED_OPEN_END] = s2_last_reg && in_check && !summary_last;

      beat_flag[beat_proc] = |rule;
      beat_detail[4*beat_proc+:4] = 4'd0;
      for (rule_index = RULES - 1; rule_index >= 0; rule_index = rule_index - 1) begin
        if (rule[rule_index]) begin
          beat_detail[4*beat_proc+:4] = rule_index[3:0];
        end
      end

      if (summary_first) begin
        open_next[beat_proc] = !summary_last;
        edges_next[EDGES_W*beat_proc+:EDGES_W] = edges_sum;
        age_next[AGE_W*beat_proc+:AGE_W] = age_now;
        if (proc_checks != CHECKS_LIMIT) begin
          checks_next[CHECKS_W*beat_proc+:CHECKS_W] = proc_checks + 1'b1;
        end
      end else if (proc_open) begin
        open_next[beat_proc] = !summary_last;
        edges_next[EDGES_W*beat_proc+:EDGES_W] = edges_sum;
        age_next[AGE_W*beat_proc+:AGE_W] = age_now;
      end
    end
  end

  // Pick lowest flagged processor
  reg [BOL_BP_PROC_W-1:0] s3_proc;
  integer first_proc;
  always @* begin
    s3_proc = {BOL_BP_PROC_W{1'b0}};
    for (first_proc = PROCS - 1; first_proc >= 0; first_proc = first_proc - 1) begin
      if (s3_flag_reg[first_proc]) begin
        s3_proc = first_proc[BOL_BP_PROC_W-1:0];
      end
    end
  end

  wire s3_found = s3_valid_reg && (|s3_flag_reg);
  wire [ENTRY_W-1:0] s3_entry = {s3_proc, s3_beat_reg};

  // Sequence the walk
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= WALK_IDLE;
      beats_reg <= {BOL_BP_BEATS_W{1'b0}};
      slot_reg <= {BOL_QUBIT_W{1'b0}};
      chunk_reg <= {CHUNK_INDEX_W{1'b0}};
      beat_reg <= {BOL_BP_BEAT_W{1'b0}};
      issue_done_reg <= 1'b0;
      done_reg <= 1'b0;
      found_reg <= 1'b0;
      kind_reg <= BOL_VIOL_NONE;
      detail_reg <= 4'd0;
      entry_reg <= {BOL_VREG_ENTRY_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        beats_reg <= beats;
        slot_reg <= {BOL_QUBIT_W{1'b0}};
        chunk_reg <= {CHUNK_INDEX_W{1'b0}};
        beat_reg <= {BOL_BP_BEAT_W{1'b0}};
        issue_done_reg <= 1'b0;
        found_reg <= 1'b0;
        kind_reg <= BOL_VIOL_NONE;
        detail_reg <= 4'd0;
        entry_reg <= {BOL_VREG_ENTRY_W{1'b0}};
        state_reg <= beats_zero ? WALK_REPORT : WALK_PLACE;
      end else begin
        case (state_reg)
          WALK_PLACE: begin
            if (place_issue) begin
              slot_reg <= slot_reg + 1'b1;
              issue_done_reg <= slot_reg == SLOT_END;
            end
            if (r2_duplicate) begin
              found_reg  <= 1'b1;
              kind_reg   <= BOL_VIOL_PLACEMENT;
              detail_reg <= BOL_PLACE_DUPLICATE;
              entry_reg  <= {{(BOL_VREG_ENTRY_W - BOL_QUBIT_W) {1'b0}}, r2_slot_reg};
              state_reg  <= WALK_REPORT;
            end else if (r2_valid_reg && r2_last_reg) begin
              issue_done_reg <= 1'b0;
              state_reg <= WALK_MISSING;
            end
          end

          WALK_MISSING: begin
            if (!issue_done_reg) begin
              chunk_reg <= chunk_reg + 1'b1;
              issue_done_reg <= chunk_reg == CHUNK_END;
            end
            if (m1_found) begin
              found_reg  <= 1'b1;
              kind_reg   <= BOL_VIOL_PLACEMENT;
              detail_reg <= BOL_PLACE_MISSING;
              entry_reg  <= {{(BOL_VREG_ENTRY_W - BOL_QUBIT_W) {1'b0}}, m1_chunk_reg, m1_lowest};
              state_reg  <= WALK_REPORT;
            end else if (m1_valid_reg && m1_last_reg) begin
              issue_done_reg <= 1'b0;
              state_reg <= WALK_SCHED;
            end
          end

          WALK_SCHED: begin
            if (sched_issue) begin
              beat_reg <= beat_reg + 1'b1;
              issue_done_reg <= sched_issue_last;
            end
            if (s3_found) begin
              found_reg  <= 1'b1;
              kind_reg   <= BOL_VIOL_SCHEDULE;
              detail_reg <= s3_detail_reg[4*s3_proc+:4];
              entry_reg  <= {{(BOL_VREG_ENTRY_W - ENTRY_W) {1'b0}}, s3_entry};
              state_reg  <= WALK_REPORT;
            end else if (s3_valid_reg && s3_last_reg) begin
              state_reg <= WALK_REPORT;
            end
          end

          WALK_REPORT: begin
            done_reg  <= 1'b1;
            state_reg <= WALK_IDLE;
          end

          default: begin
            state_reg <= WALK_IDLE;
          end
        endcase
      end
    end
  end

  // Run placement pipeline
  // The map bit of the slot ahead lands one cycle too late for the next
  // slot's map read, so that pair is compared directly.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      place_data_valid_reg <= 1'b0;
      place_data_last_reg <= 1'b0;
      r1_valid_reg <= 1'b0;
      r1_last_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r2_last_reg <= 1'b0;
      placed_reg <= {MAP_BITS{1'b0}};
    end else begin
      place_data_valid_reg <= place_issue;
      place_data_last_reg <= place_issue && (slot_reg == SLOT_END);
      r1_valid_reg <= place_data_valid_reg && (state_reg == WALK_PLACE);
      r1_last_reg <= place_data_last_reg;
      r2_valid_reg <= r1_valid_reg && (state_reg == WALK_PLACE);
      r2_last_reg <= r1_last_reg;
      if (r2_valid_reg && r2_placed_reg) begin
        placed_reg[r2_map_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    place_data_slot_reg <= slot_reg;
    r1_placed_reg <= place_valid && place_in_range;
    r1_qubit_reg <= place_qubit;
    r1_slot_reg <= place_data_slot_reg;
    r2_placed_reg <= r1_placed_reg;
    r2_ahead_reg <= r2_valid_reg && r2_placed_reg && (r2_qubit_reg == r1_qubit_reg);
    r2_qubit_reg <= r1_qubit_reg;
    r2_slot_reg <= r1_slot_reg;
    r2_word_reg <= r1_word;
  end

  // Run missing-qubit scan
  always @(posedge clk) begin
    if (!rst_n || start) begin
      m1_valid_reg <= 1'b0;
      m1_last_reg  <= 1'b0;
    end else begin
      m1_valid_reg <= (state_reg == WALK_MISSING) && !issue_done_reg && !m1_found;
      m1_last_reg  <= chunk_reg == CHUNK_END;
    end
  end

  always @(posedge clk) begin
    m1_chunk_reg   <= chunk_reg;
    m1_missing_reg <= chunk_missing;
  end

  // Run schedule pipeline
  wire sched_running = state_reg == WALK_SCHED;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      sched_data_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      open_reg <= {PROCS{1'b0}};
      edges_reg <= {PROCS * EDGES_W{1'b0}};
      age_reg <= {PROCS * AGE_W{1'b0}};
      checks_reg <= {PROCS * CHECKS_W{1'b0}};
    end else begin
      sched_data_valid_reg <= sched_issue;
      s1_valid_reg <= sched_data_valid_reg && sched_running;
      s2_valid_reg <= s1_valid_reg && sched_running;
      s3_valid_reg <= s2_valid_reg && sched_running;
      if (s2_valid_reg) begin
        open_reg <= open_next;
        edges_reg <= edges_next;
        age_reg <= age_next;
        checks_reg <= checks_next;
      end
    end
  end

  always @(posedge clk) begin
    sched_data_last_reg <= sched_issue_last;
    sched_data_beat_reg <= beat_reg;
    s1_last_reg <= sched_data_last_reg;
    s1_beat_reg <= sched_data_beat_reg;
    s1_port_valid_reg <= word_port_valid;
    s1_offset_reg <= word_offset;
    s1_first_reg <= word_first;
    s1_last_flag_reg <= word_last;
    s2_last_reg <= s1_last_reg;
    s2_beat_reg <= s1_beat_reg;
    s2_summary_reg <= summary;
    s3_last_reg <= s2_last_reg;
    s3_beat_reg <= s2_beat_reg;
    s3_flag_reg <= beat_flag;
    s3_detail_reg <= beat_detail;
  end

  assign busy = walking;
  // The walk goes on in the next cycle after a start and from every state
  // but its report, which returns to idle
  assign busy_next = start || state_reg == WALK_PLACE || state_reg == WALK_MISSING ||
      state_reg == WALK_SCHED;
  assign done = done_reg;
  assign violation_valid = found_reg;
  assign violation_kind = kind_reg;
  assign violation_detail = detail_reg;
  assign violation_entry = entry_reg;

endmodule
