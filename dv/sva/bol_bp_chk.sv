// BP pre-decoder checker

module bol_bp_chk #(
    parameter int MAX_QUBITS = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic start,
    input logic done,
    input logic fault,
    input logic seed_cut,
    input logic [4:0] iterations,
    input logic [4:0] iterations_run,
    input logic [11:0] seeded,
    input logic iteration_start,
    input logic [8:0] beats,
    input logic expired,
    input logic q2c_rd_en,
    input logic tog_valid,
    input logic cor_push,
    input logic [5:0] cor_room,
    input logic tbl_wr_valid,
    input logic tbl_clear,
    input logic tbl_clear_busy,
    input logic chk_start,
    input logic chk_busy,
    input logic chk_done,
    input logic [127:0] port_valid,
    input logic [128*5-1:0] port_offset,
    input logic [127:0] read_valid,
    input logic [128*$clog2(MAX_QUBITS/128)-1:0] read_row,
    input logic [127:0] write_valid,
    input logic [128*$clog2(MAX_QUBITS/128)-1:0] write_row,
    input logic store_fault,
    input logic soft_round,
    input logic class_read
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

  localparam int Banks = BOL_BP_BANKS;
  localparam int Rows = MAX_QUBITS / Banks;
  localparam int RowW = $clog2(Rows);
  localparam int Slots = Banks * Rows;
  localparam int Period = BOL_BP_DELAY + BOL_BP_ITER_OVERHEAD;

  // Cycle count and run tracking
  int unsigned cycle;
  logic running;
  int unsigned toggles;
  int unsigned takes;
  int unsigned last_start;
  logic started_any;
  logic expired_past;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      cycle <= 0;
      running <= 1'b0;
      toggles <= 0;
      takes <= 0;
      started_any <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (idle && start) begin
        running <= 1'b1;
        toggles <= 0;
        takes <= 0;
        started_any <= 1'b0;
      end else begin
        if (done) begin
          running <= 1'b0;
        end
        toggles <= toggles + 32'(tog_valid);
        takes   <= takes + 32'(q2c_rd_en);
        if (iteration_start) begin
          started_any <= 1'b1;
          last_start  <= cycle;
        end
      end
    end
  end

  // Shadow of the pending bits: the cycle of each slot's open read
  int read_cycle[Slots];
  logic [Slots-1:0] shadow_pending;
  logic [Banks-1:0] shadow_hit;

  always_comb begin
    shadow_hit = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (read_valid[bank] && shadow_pending[bank*Rows+int'(read_row[bank*RowW+:RowW])]) begin
        shadow_hit[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (idle && start)) begin
      shadow_pending <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (write_valid[bank]) begin
          shadow_pending[bank*Rows+int'(write_row[bank*RowW+:RowW])] <= 1'b0;
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (read_valid[bank]) begin
          shadow_pending[bank*Rows+int'(read_row[bank*RowW+:RowW])] <= 1'b1;
          read_cycle[bank*Rows+int'(read_row[bank*RowW+:RowW])] <= int'(cycle);
        end
      end
    end
  end

  // Write each posterior back exactly DELAY cycles after its read
  always_ff @(posedge clk) begin
    if (rst_n && reset_seen && running && !store_fault) begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (write_valid[bank]) begin
          a_write_after_delay :
          assert (shadow_pending[bank*Rows+int'(write_row[bank*RowW+:RowW])] &&
                  int'(cycle) - read_cycle[bank*Rows+int'(write_row[bank*RowW+:RowW])] ==
                  BOL_BP_DELAY)
          else $error("bank %0d: write-back not %0d cycles after its read", bank, BOL_BP_DELAY);
        end
      end
    end
  end

  // Flag a fault exactly when a read meets a pending slot
  a_fault_on_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n || !running) shadow_hit != '0 |=> store_fault)
  else $error("read of a pending slot not flagged");

  a_no_fault_without_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n || !running) $rose(
      store_fault
  ) |-> $past(
      shadow_hit != '0
  ))
  else $error("fault flagged without a read of a pending slot");

  // Select at most one port per bank and beat
  logic [Banks-1:0] bank_taken;
  logic bank_shared;

  always_comb begin
    bank_taken  = '0;
    bank_shared = 1'b0;
    for (int index = 0; index < 128; index++) begin
      if (port_valid[index]) begin
        if (bank_taken[(index%4)*32+int'(port_offset[index*5+:5])]) begin
          bank_shared = 1'b1;
        end
        bank_taken[(index%4)*32+int'(port_offset[index*5+:5])] = 1'b1;
      end
    end
  end

  a_switch_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !bank_shared)
  else $error("two ports select one bank in one beat");

  // A reset empties the access pipeline, so the first cycle after it reads
  // nothing, whatever the processors requested in the reset cycle
  a_read_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   read_valid == ($past(rst_n) ? $past(bank_taken) : '0))
  else $error("bank reads differ from the port requests");

  // Seed atomicity
  a_take_before_expiry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) q2c_rd_en |-> !expired)
  else $error("qubit seeded after the deadline expired");

  a_toggle_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) q2c_rd_en |-> ##2 tog_valid)
  else $error("seeded qubit without its toggle");

  a_toggle_has_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tog_valid |-> $past(q2c_rd_en, 2))
  else $error("toggle without a seeded qubit");

  a_one_toggle_per_qubit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> toggles == 32'(seeded) && takes == 32'(seeded))
  else $error("seeded %0d with %0d toggles", seeded, toggles);

  a_cut_means_expired :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done && seed_cut |-> $past(expired))
  else $error("seed cut without the deadline");

  // Results at done
  a_fault_seeds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done && fault |-> seeded == 0 && toggles == 0)
  else $error("faulted run seeded qubits");

  a_iterations_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> iterations_run <= iterations)
  else $error("ran %0d of %0d iterations", iterations_run, iterations);

  a_no_seed_without_iteration :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) q2c_rd_en |-> iterations_run != 0)
  else $error("seed without a completed iteration");

  // Iteration spacing
  a_iteration_period :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   iteration_start && started_any && running |->
                   cycle - last_start == 32'(beats) + Period)
  else $error("iteration started %0d cycles after the last", cycle - last_start);

  // Handshakes
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |=> !done)
  else $error("done held");

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> running)
  else $error("done without a start");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start |-> idle)
  else $error("start while BP runs");

  a_iteration_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) iteration_start |-> running)
  else $error("iteration outside a run");

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cor_push |-> cor_room != 0)
  else $error("beat pushed into a full output FIFO");

  a_push_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cor_push || tog_valid |-> running)
  else $error("seed output outside a run");

  a_no_table_write_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tbl_wr_valid || tbl_clear |-> !running || done)
  else $error("table write during a run");

  a_no_write_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tbl_clear_busy |-> !tbl_wr_valid)
  else $error("table write during the load clear");

  a_check_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) chk_start |-> (!running || done) && !chk_busy)
  else $error("table check started during a run or a check");

  // Classes are read only in a soft round
  a_class_read_in_soft_round :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_read |-> running && soft_round)
  else $error("class read outside a soft round");

  a_check_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) chk_done |=> !chk_done)
  else $error("check done held");

endmodule

// Processor checker
module bol_bp_proc_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_read,
    input logic [1:0] deferred_valid,
    input logic [1:0] bank_new_write,
    input logic [2:0] queue_count,
    input logic queue_pop,
    input logic flush,
    input logic iteration_begin,
    input logic state_read,
    input logic last_ordinal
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

  localparam int QueueDepth = 4;

  // Track the last check state of the iteration
  // A further check would wrap the ordinal onto the iteration's first check,
  // which the commit check's limit must prevent.
  logic store_full;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || iteration_begin) store_full <= 1'b0;
    else if (state_read && last_ordinal) store_full <= 1'b1;
  end

  a_ordinal_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_read && !iteration_begin |-> !store_full)
  else $error("%m: a check started past the processor's check states");

  a_state_write_drains :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   (deferred_valid & (bank_read | bank_new_write)) == '0)
  else $error("%m: check state write held over a second access");

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(queue_count) <= QueueDepth)
  else $error("%m: finished-check queue overflows");

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_pop |-> queue_count != 0)
  else $error("%m: write-back without a finished check");

endmodule

bind bol_bp bol_bp_chk #(
    .MAX_QUBITS(MAX_QUBITS)
) u_bp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .start(start),
    .done(done),
    .fault(fault),
    .seed_cut(seed_cut),
    .iterations(limit_reg),
    .iterations_run(iterations_run),
    .seeded(seeded),
    .iteration_start(iteration_start),
    .beats(beats),
    .expired(expired),
    .q2c_rd_en(q2c_rd_en),
    .tog_valid(tog_valid),
    .cor_push(cor_push),
    .cor_room(cor_room),
    .tbl_wr_valid(tbl_wr_valid),
    .tbl_clear(tbl_clear),
    .tbl_clear_busy(tbl_clear_busy),
    .chk_start(chk_start),
    .chk_busy(chk_busy),
    .chk_done(chk_done),
    .port_valid(port_valid),
    .port_offset(port_offset),
    .read_valid(u_store.read_valid),
    .read_row(u_store.read_row),
    .write_valid(u_store.write_valid),
    .write_row(u_store.write_row),
    .store_fault(store_fault),
    .soft_round(soft_reg),
    .class_read(class_read)
);

bind bol_bp_proc bol_bp_proc_chk u_bp_proc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bank_read(u_state.bank_read),
    .deferred_valid(u_state.deferred_valid_reg),
    .bank_new_write(u_state.bank_new_write),
    .queue_count(u_writeback.queue_count_reg),
    .queue_pop(u_writeback.queue_pop),
    .flush(flush),
    .iteration_begin(iteration_begin),
    .state_read(state_read),
    .last_ordinal(&check_ordinal)
);
