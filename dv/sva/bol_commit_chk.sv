// Commit checker

module bol_commit_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [9:0] start_gen,
    input logic [7:0] start_mask,
    input logic busy,
    input logic g2q_rd_en,
    input logic [9:0] g2q_rd_index,
    input logic [91:0] g2q_rd_data,
    input logic adj_rd_en,
    input logic [9:0] adj_rd_index,
    input logic [296:0] adj_rd_data,
    input logic tog_valid,
    input logic [87:0] tog_qubits,
    input logic [7:0] tog_qubit_mask,
    input logic [159:0] tog_checks,
    input logic [15:0] tog_check_mask,
    input logic changed_valid,
    input logic [159:0] changed_checks,
    input logic [15:0] changed_mask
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

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Commit in flight, its selection and the entries its read returned
  logic pending;
  logic read_done;
  logic entries_read;
  logic reported;
  logic [BOL_GEN_W-1:0] gen_held;
  logic [BOL_MASK_W-1:0] subset_held;
  logic [BOL_MAX_WEIGHT*BOL_QUBIT_W-1:0] qubits_read;
  logic [BOL_MAX_ADJ*BOL_CHECK_W-1:0] checks_read;
  logic [BOL_MAX_ADJ-1:0] toggles_read;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      pending <= 1'b0;
      read_done <= 1'b0;
      entries_read <= 1'b0;
      reported <= 1'b0;
    end else if (start && !busy) begin
      pending <= 1'b1;
      read_done <= 1'b0;
      entries_read <= 1'b0;
      reported <= 1'b0;
      gen_held <= start_gen;
      subset_held <= start_mask;
    end else begin
      read_done <= g2q_rd_en;
      if (read_done) begin
        entries_read <= 1'b1;
        qubits_read  <= g2q_rd_data[BOL_G2Q_QUBIT_LSB+:BOL_MAX_WEIGHT*BOL_QUBIT_W];
        for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
          checks_read[slot*BOL_CHECK_W+:BOL_CHECK_W] <=
              adj_rd_data[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+:BOL_CHECK_W];
          toggles_read[slot] <=
              ^(adj_rd_data[BOL_ADJ_SLOT_LSB+slot*BOL_ADJ_SLOT_W+BOL_CHECK_W+:BOL_MASK_W] & subset_held);
        end
      end
      if (changed_valid) begin
        reported <= 1'b1;
      end
      if (!busy && !tog_valid) begin
        pending <= 1'b0;
      end
    end
  end

  // Qubits of the subset, in the slots of the entry
  function automatic bit qubits_match();
    for (int slot = 0; slot < BOL_MAX_WEIGHT; slot++) begin
      if (subset_held[slot] &&
          tog_qubits[slot*BOL_QUBIT_W+:BOL_QUBIT_W] != qubits_read[slot*BOL_QUBIT_W+:BOL_QUBIT_W])
        return 0;
    end
    return 1;
  endfunction

  // Checks of the entry whose mask meets the subset an odd number of times
  function automatic bit checks_match(input logic [159:0] checks, input logic [15:0] mask);
    for (int slot = 0; slot < BOL_MAX_ADJ; slot++) begin
      if (mask[slot] != toggles_read[slot]) return 0;
      if (mask[slot] &&
          checks[slot*BOL_CHECK_W+:BOL_CHECK_W] != checks_read[slot*BOL_CHECK_W+:BOL_CHECK_W])
        return 0;
    end
    return 1;
  endfunction

  a_reads_own_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) g2q_rd_en || adj_rd_en |->
      pending && g2q_rd_en && adj_rd_en && g2q_rd_index == gen_held && adj_rd_index == gen_held)
  else $error("%m: table read of generator %0d outside its commit of %0d", g2q_rd_index, gen_held);

  a_toggles_subset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tog_valid |->
      pending && entries_read && tog_qubit_mask == subset_held && qubits_match() &&
      checks_match(
      tog_checks, tog_check_mask
  ))
  else
    $error(
        "%m: toggle of generator %0d differs from its subset %02x and entries",
        gen_held,
        subset_held
    );

  a_changes_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) changed_valid |->
      pending && entries_read && !reported && checks_match(
      changed_checks, changed_mask
  ))
  else $error("%m: changed checks of generator %0d reported twice or not as toggled", gen_held);

endmodule

bind bol_commit bol_commit_chk u_commit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_gen(start_gen),
    .start_mask(start_mask),
    .busy(busy),
    .g2q_rd_en(g2q_rd_en),
    .g2q_rd_index(g2q_rd_index),
    .g2q_rd_data(g2q_rd_data),
    .adj_rd_en(adj_rd_en),
    .adj_rd_index(adj_rd_index),
    .adj_rd_data(adj_rd_data),
    .tog_valid(tog_valid),
    .tog_qubits(tog_qubits),
    .tog_qubit_mask(tog_qubit_mask),
    .tog_checks(tog_checks),
    .tog_check_mask(tog_check_mask),
    .changed_valid(changed_valid),
    .changed_checks(changed_checks),
    .changed_mask(changed_mask)
);
