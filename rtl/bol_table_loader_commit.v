// Table loader commit checks

module bol_table_loader_commit (
    clk,
    rst_n,
    clear_start,
    num_qubits,
    x_gens,
    z_gens,
    entry_valid,
    checked_valid,
    checked_write,
    checked_violation,
    checked_kind,
    checked_lane,
    checked_table,
    checked_sub,
    checked_index,
    writes_pending,
    commit_request,
    commit_idle,
    commit_done,
    commit_violation,
    commit_unwritten,
    violation_valid,
    violation,
    chk_start,
    chk_done,
    chk_violation_valid,
    chk_violation_kind,
    chk_violation_detail,
    chk_violation_entry
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_BP = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INDEX_W = BOL_TBL_EXT_INDEX_W;

  input wire clk;
  input wire rst_n;
  input wire clear_start;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_gens;
  input wire [BOL_NG_W-1:0] z_gens;
  input wire entry_valid;
  input wire checked_valid;
  input wire checked_write;
  input wire checked_violation;
  input wire [4-1:0] checked_kind;
  input wire checked_lane;
  input wire [2-1:0] checked_table;
  input wire [2-1:0] checked_sub;
  input wire [INDEX_W-1:0] checked_index;
  input wire writes_pending;
  input wire commit_request;
  output wire commit_idle;
  output wire commit_done;
  output wire commit_violation;
  output wire commit_unwritten;
  output wire violation_valid;
  output wire [32-1:0] violation;
  output wire [2-1:0] chk_start;
  input wire [2-1:0] chk_done;
  input wire [2-1:0] chk_violation_valid;
  input wire [2*4-1:0] chk_violation_kind;
  input wire [2*4-1:0] chk_violation_detail;
  input wire [2*BOL_VREG_ENTRY_W-1:0] chk_violation_entry;

  // Violation register fields
  localparam integer VIOL_GAP_W = BOL_VREG_SUB_LSB - BOL_VREG_ENTRY_W;

  // Written-bit scan
  localparam integer SCAN_W = 64;
  localparam integer SCAN_LOG2 = 6;
  localparam integer GEN_CHUNKS = (MAX_GENS + SCAN_W - 1) / SCAN_W;
  localparam integer QUBIT_CHUNKS = (MAX_QUBITS + SCAN_W - 1) / SCAN_W;
  localparam integer SCAN_CHUNKS = (QUBIT_CHUNKS > GEN_CHUNKS) ? QUBIT_CHUNKS : GEN_CHUNKS;
  localparam integer SCAN_BITS = SCAN_CHUNKS * SCAN_W;
  localparam integer CHUNK_W = (SCAN_CHUNKS > 1) ? $clog2(SCAN_CHUNKS) : 1;
  localparam integer LIMIT_HI_W = BOL_NQ_W - SCAN_LOG2;
  localparam integer SCAN_LAST = SCAN_CHUNKS - 1;
  localparam [CHUNK_W-1:0] CHUNK_LAST = SCAN_LAST[CHUNK_W-1:0];

  // Written-bit positions
  localparam integer SLOT_W = BOL_QUBIT_W + 2;
  localparam integer GEN_SLOT_W = $clog2(2 * MAX_GENS);
  localparam integer QUBIT_SLOT_W = $clog2(2 * MAX_QUBITS);
  localparam [SLOT_W-1:0] GEN_LANE_BASE = MAX_GENS[SLOT_W-1:0];
  localparam [SLOT_W-1:0] QUBIT_LANE_BASE = MAX_QUBITS[SLOT_W-1:0];

  // Commit states
  localparam [2:0] COMMIT_IDLE = 3'd0;
  localparam [2:0] COMMIT_DRAIN = 3'd1;
  localparam [2:0] COMMIT_SCAN = 3'd2;
  localparam [2:0] COMMIT_REPORT = 3'd3;
  localparam [2:0] COMMIT_DONE = 3'd4;
  localparam [2:0] COMMIT_SETTLE = 3'd5;
  localparam [2:0] COMMIT_CHECK = 3'd6;
  localparam [2:0] COMMIT_RECORD = 3'd7;

  // Violation and written bits
  reg [31:0] violation_reg;
  reg [2*MAX_GENS-1:0] gen_written_reg;
  reg [2*MAX_GENS-1:0] check_written_reg;
  reg [2*MAX_QUBITS-1:0] qubit_written_reg;

  // Commit evaluation
  reg [2:0] commit_state_reg;
  reg [CHUNK_W-1:0] scan_chunk_reg;
  reg unwritten_reg;
  reg commit_done_reg;
  reg commit_violation_reg;
  reg commit_unwritten_reg;
  reg [1:0] chk_start_reg;
  reg [1:0] chk_seen_reg;
  reg [1:0] chk_found_reg;
  reg [2*4-1:0] chk_kind_reg;
  reg [2*4-1:0] chk_detail_reg;
  reg [2*BOL_VREG_ENTRY_W-1:0] chk_entry_reg;

  assign commit_idle = commit_state_reg == COMMIT_IDLE;

  // Field the entry violation
  wire checked_ext = checked_table == BOL_TABLE_EXTENDED;
  wire [3:0] violation_detail = (checked_kind == BOL_VIOL_SCHEDULE) ? BOL_SCHED_ROW : 4'd0;
  wire [1:0] violation_sub = checked_ext ? checked_sub : 2'b00;

  // Pick first lane violation of the commit check
  wire chk_pick_z = !chk_found_reg[0];
  wire [3:0] chk_kind = chk_pick_z ? chk_kind_reg[4+:4] : chk_kind_reg[0+:4];
  wire [3:0] chk_detail = chk_pick_z ? chk_detail_reg[4+:4] : chk_detail_reg[0+:4];
  wire [1:0] chk_sub = (chk_kind == BOL_VIOL_SCHEDULE) ? BOL_SUB_SCHEDULE : BOL_SUB_PLACEMENT;
  wire [BOL_VREG_ENTRY_W-1:0] chk_entry = chk_pick_z ? chk_entry_reg[BOL_VREG_ENTRY_W+:BOL_VREG_ENTRY_W] :
      chk_entry_reg[0+:BOL_VREG_ENTRY_W];
  wire chk_record = (commit_state_reg == COMMIT_RECORD) && (|chk_found_reg);

  // Record first violation
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      violation_reg <= 32'd0;
    end else if (checked_violation && !violation_reg[31]) begin
      violation_reg <= {
        1'b1,
        checked_lane,
        checked_table,
        checked_kind,
        violation_detail,
        violation_sub,
        {VIOL_GAP_W{1'b0}},
        {(BOL_VREG_ENTRY_W - INDEX_W) {1'b0}},
        checked_index
      };
    end else if (chk_record && !violation_reg[31]) begin
      violation_reg <= {
        1'b1,
        chk_pick_z,
        BOL_TABLE_EXTENDED,
        chk_kind,
        chk_detail,
        chk_sub,
        {VIOL_GAP_W{1'b0}},
        chk_entry
      };
    end
  end

  assign violation_valid = violation_reg[31];
  assign violation = violation_reg;

  // Mark written entries
  wire [SLOT_W-1:0] checked_index_wide = checked_index;
  // Indices on the write path are below the build maximum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] gen_slot_wide = checked_lane ? GEN_LANE_BASE + checked_index_wide : checked_index_wide;
  wire [SLOT_W-1:0] qubit_slot_wide = checked_lane ? QUBIT_LANE_BASE + checked_index_wide : checked_index_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GEN_SLOT_W-1:0] gen_slot = gen_slot_wide[GEN_SLOT_W-1:0];
  wire [QUBIT_SLOT_W-1:0] qubit_slot = qubit_slot_wide[QUBIT_SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      gen_written_reg   <= {2 * MAX_GENS{1'b0}};
      check_written_reg <= {2 * MAX_GENS{1'b0}};
      qubit_written_reg <= {2 * MAX_QUBITS{1'b0}};
    end else if (checked_write) begin
      case (checked_table)
        BOL_TABLE_GEN:   gen_written_reg[gen_slot] <= 1'b1;
        BOL_TABLE_CHECK: check_written_reg[gen_slot] <= 1'b1;
        BOL_TABLE_QUBIT: qubit_written_reg[qubit_slot] <= 1'b1;
        default: begin
        end
      endcase
    end
  end

  // Pad written bits to whole chunks
  reg [SCAN_BITS-1:0] x_gen_scan;
  reg [SCAN_BITS-1:0] z_gen_scan;
  reg [SCAN_BITS-1:0] x_check_scan;
  reg [SCAN_BITS-1:0] z_check_scan;
  reg [SCAN_BITS-1:0] x_qubit_scan;
  reg [SCAN_BITS-1:0] z_qubit_scan;

  always @* begin
    x_gen_scan = {SCAN_BITS{1'b1}};
    z_gen_scan = {SCAN_BITS{1'b1}};
    x_check_scan = {SCAN_BITS{1'b1}};
    z_check_scan = {SCAN_BITS{1'b1}};
    x_qubit_scan = {SCAN_BITS{1'b1}};
    z_qubit_scan = {SCAN_BITS{1'b1}};
    x_gen_scan[0+:MAX_GENS] = gen_written_reg[0+:MAX_GENS];
    z_gen_scan[0+:MAX_GENS] = gen_written_reg[MAX_GENS+:MAX_GENS];
    x_check_scan[0+:MAX_GENS] = check_written_reg[0+:MAX_GENS];
    z_check_scan[0+:MAX_GENS] = check_written_reg[MAX_GENS+:MAX_GENS];
    x_qubit_scan[0+:MAX_QUBITS] = qubit_written_reg[0+:MAX_QUBITS];
    z_qubit_scan[0+:MAX_QUBITS] = qubit_written_reg[MAX_QUBITS+:MAX_QUBITS];
  end

  // Find unwritten entries in chunk
  // Every chunk is reduced to one flag ahead of the scan, and only the chunk
  // that a geometry limit cuts is masked, so the scan's chunk select picks
  // one flag per table rather than a whole chunk of written bits.
  wire [BOL_NQ_W-1:0] x_gens_wide = {1'b0, x_gens};
  wire [BOL_NQ_W-1:0] z_gens_wide = {1'b0, z_gens};
  wire [6*SCAN_BITS-1:0] scan_tables = {
    z_qubit_scan, x_qubit_scan, z_check_scan, x_check_scan, z_gen_scan, x_gen_scan
  };
  wire [6*BOL_NQ_W-1:0] scan_limits = {
    num_qubits, num_qubits, x_gens_wide, z_gens_wide, z_gens_wide, x_gens_wide
  };
  wire [LIMIT_HI_W-1:0] scan_chunk_wide = {{(LIMIT_HI_W - CHUNK_W) {1'b0}}, scan_chunk_reg};
  wire [5:0] table_unwritten;

  genvar table_index;
  genvar chunk_index;
  generate
    for (table_index = 0; table_index < 6; table_index = table_index + 1) begin : g_scan_table
      wire [SCAN_BITS-1:0] written = scan_tables[table_index*SCAN_BITS+:SCAN_BITS];
      wire [BOL_NQ_W-1:0] limit = scan_limits[table_index*BOL_NQ_W+:BOL_NQ_W];
      wire [LIMIT_HI_W-1:0] limit_chunk = limit[BOL_NQ_W-1:SCAN_LOG2];
      wire [SCAN_W-1:0] cut_written = written[SCAN_W*limit_chunk[CHUNK_W-1:0]+:SCAN_W];
      reg [SCAN_W-1:0] cut_below;
      wire [SCAN_CHUNKS-1:0] chunk_open;
      wire cut_open;

      // Flag each chunk with an unwritten entry
      for (
          chunk_index = 0; chunk_index < SCAN_CHUNKS; chunk_index = chunk_index + 1
      ) begin : g_chunk
        assign chunk_open[chunk_index] = ~&written[chunk_index*SCAN_W+:SCAN_W];
      end

      // Mask the chunk that the limit cuts
      always @* begin : p_cut_below
        integer bit_index;
        for (bit_index = 0; bit_index < SCAN_W; bit_index = bit_index + 1) begin
          cut_below[bit_index] = bit_index < limit[SCAN_LOG2-1:0];
        end
      end
      assign cut_open = |(~cut_written & cut_below);

      assign table_unwritten[table_index] = (scan_chunk_wide < limit_chunk) &
          chunk_open[scan_chunk_reg] | (scan_chunk_wide == limit_chunk) & cut_open;
    end
  endgenerate

  // Evaluate commit
  // The drain waits until the last write has reached the RAMs, because the
  // BP checks and the first round read the tables right after it. The write
  // port stays closed one cycle past commit_done so that load mode has ended
  // before the next beat can be accepted.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_state_reg <= COMMIT_IDLE;
      scan_chunk_reg <= {CHUNK_W{1'b0}};
      unwritten_reg <= 1'b0;
      commit_done_reg <= 1'b0;
      commit_violation_reg <= 1'b0;
      commit_unwritten_reg <= 1'b0;
      chk_start_reg <= 2'b00;
    end else begin
      commit_done_reg <= 1'b0;
      chk_start_reg   <= 2'b00;
      case (commit_state_reg)
        COMMIT_IDLE: begin
          if (commit_request) begin
            commit_state_reg <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          scan_chunk_reg <= {CHUNK_W{1'b0}};
          unwritten_reg  <= 1'b0;
          if (!entry_valid && !checked_valid && !writes_pending) begin
            commit_state_reg <= COMMIT_SCAN;
          end
        end
        COMMIT_SCAN: begin
          unwritten_reg  <= unwritten_reg || (|table_unwritten);
          scan_chunk_reg <= scan_chunk_reg + 1'b1;
          if (scan_chunk_reg == CHUNK_LAST) begin
            commit_state_reg <= (HAS_BP != 0) ? COMMIT_CHECK : COMMIT_REPORT;
            chk_start_reg <= {2{HAS_BP != 0}};
          end
        end
        COMMIT_CHECK: begin
          if (!(|chk_start_reg) && (&(chk_seen_reg | chk_done))) begin
            commit_state_reg <= COMMIT_RECORD;
          end
        end
        COMMIT_RECORD: begin
          commit_state_reg <= COMMIT_REPORT;
        end
        COMMIT_REPORT: begin
          commit_done_reg <= 1'b1;
          commit_violation_reg <= violation_reg[31];
          commit_unwritten_reg <= unwritten_reg;
          commit_state_reg <= COMMIT_DONE;
        end
        COMMIT_DONE: begin
          commit_state_reg <= COMMIT_SETTLE;
        end
        default: begin
          commit_state_reg <= COMMIT_IDLE;
        end
      endcase
    end
  end

  // Collect lane check results
  always @(posedge clk) begin
    if (!rst_n || (|chk_start_reg)) begin
      chk_seen_reg  <= 2'b00;
      chk_found_reg <= 2'b00;
    end else begin
      chk_seen_reg  <= chk_seen_reg | chk_done;
      chk_found_reg <= chk_found_reg | (chk_done & chk_violation_valid);
    end
  end

  integer chk_lane;
  always @(posedge clk) begin
    for (chk_lane = 0; chk_lane < 2; chk_lane = chk_lane + 1) begin
      if (chk_done[chk_lane]) begin
        chk_kind_reg[4*chk_lane+:4] <= chk_violation_kind[4*chk_lane+:4];
        chk_detail_reg[4*chk_lane+:4] <= chk_violation_detail[4*chk_lane+:4];
        chk_entry_reg[BOL_VREG_ENTRY_W*chk_lane+:BOL_VREG_ENTRY_W] <=
            chk_violation_entry[BOL_VREG_ENTRY_W*chk_lane+:BOL_VREG_ENTRY_W];
      end
    end
  end

  assign chk_start = chk_start_reg;
  assign commit_done = commit_done_reg;
  assign commit_violation = commit_violation_reg;
  assign commit_unwritten = commit_unwritten_reg;

endmodule
