// Lane proof harness

module bol_lane_formal #(
    parameter integer MAX_QUBITS = 16,
    parameter integer MAX_GENS = 8,
    parameter integer NUM_ENGINES = 1,
    parameter integer CODE_WEIGHT = 4
) (
    input logic clk,
    input logic round_start,
    input logic [1:0] round_kind,
    input logic [15:0] round_number,
    input logic [74:0] round_params,
    input logic [15:0] round_elapsed,
    input logic [MAX_GENS-1:0] round_syndrome,
    input logic [5:0] cor_room,
    input logic frame_clear_request,
    input logic [11:0] num_qubits_choice,
    input logic [10:0] num_gens_choice,
    input logic [10:0] num_checks_choice,
    input logic [MAX_GENS*4-1:0] code_weight_choice,
    input logic [MAX_GENS*CODE_WEIGHT*$clog2(MAX_QUBITS)-1:0] code_support_choice,
    input logic [MAX_GENS*MAX_QUBITS-1:0] code_checks_choice
);

  `include "bol_defs.vh"

  localparam integer QubitW = $clog2(MAX_QUBITS);
  localparam integer StepW = $clog2(MAX_GENS + 2) + 1;
  localparam integer LoadSteps = 2 * MAX_GENS + 2;

  // Code under proof
  // The code is taken from free inputs in the reset cycle and held, so the
  // proof covers every code of generator weight 1 to CODE_WEIGHT that fits
  // the build.
  logic [BOL_NQ_W-1:0] num_qubits;
  logic [BOL_NG_W-1:0] num_gens;
  logic [BOL_NG_W-1:0] num_checks;
  logic [MAX_GENS*BOL_WEIGHT_W-1:0] code_weight;
  logic [MAX_GENS*CODE_WEIGHT*QubitW-1:0] code_support;
  logic [MAX_GENS*MAX_QUBITS-1:0] code_checks;

  function automatic logic [QubitW-1:0] support_qubit(input integer gen, input integer slot);
    support_qubit = code_support[(gen*CODE_WEIGHT+slot)*QubitW+:QubitW];
  endfunction

  function automatic logic [BOL_WEIGHT_W-1:0] gen_weight(input integer gen);
    gen_weight = code_weight[gen*BOL_WEIGHT_W+:BOL_WEIGHT_W];
  endfunction

  // Check rows, cut to the geometry
  logic [MAX_QUBITS-1:0] check_row[MAX_GENS];

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      for (int qubit = 0; qubit < MAX_QUBITS; qubit++) begin
        check_row[check][qubit] = code_checks[check*MAX_QUBITS+qubit] &&
            check < int'(num_checks) && qubit < int'(num_qubits);
      end
    end
  end

  // Keep the code within the build
  always_comb begin
    geometry_fits : assume (num_qubits >= 1 && num_qubits <= MAX_QUBITS &&
        num_gens >= 1 && num_gens <= MAX_GENS && num_checks >= 1 && num_checks <= MAX_GENS);
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      assume (gen_weight(gen) >= 1 && gen_weight(gen) <= CODE_WEIGHT);
      for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
        if (slot < int'(gen_weight(gen))) begin
          assume (support_qubit(gen, slot) < num_qubits);
          for (int other = 0; other < slot; other++) begin
            assume (support_qubit(gen, other) != support_qubit(gen, slot));
          end
        end
      end
    end
  end

  // Assemble the generator entries
  // Adjacent checks are listed in ascending order. The loader accepts any
  // order, but the lane treats the slots alike, so one order stands for all.
  logic [BOL_ENTRY_W-1:0] gen_entry[MAX_GENS];

  always_comb begin
    for (int gen = 0; gen < MAX_GENS; gen++) begin
      logic [BOL_ADJ_COUNT_W-1:0] count;
      logic [BOL_MASK_W-1:0] mask;
      gen_entry[gen] = '0;
      count = '0;
      if (gen < int'(num_gens)) begin
        gen_entry[gen][0+:BOL_WEIGHT_W] = gen_weight(gen);
        for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
          if (slot < int'(gen_weight(gen))) begin
            gen_entry[gen][BOL_GEN_QUBIT_LSB+slot*BOL_QUBIT_W+:BOL_QUBIT_W] =
                BOL_QUBIT_W'(support_qubit(gen, slot));
          end
        end
        for (int check = 0; check < MAX_GENS; check++) begin
          mask = '0;
          for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
            mask[slot] = slot < int'(gen_weight(gen)) && check_row[check][support_qubit(gen, slot)];
          end
          if (mask != '0) begin
            gen_entry[gen][BOL_ADJ_SLOT_LSB+int'(count)*BOL_ADJ_SLOT_W+:BOL_ADJ_SLOT_W] = {
              mask, BOL_CHECK_W'(check)
            };
            count = count + 1'b1;
          end
        end
        gen_entry[gen][BOL_ADJ_COUNT_LSB+:BOL_ADJ_COUNT_W] = count;
      end
    end
  end

  // Check-to-generator entries, the transpose of the adjacency
  logic [BOL_ENTRY_W-1:0] check_entry[MAX_GENS];

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      logic [BOL_CHECK_GENS_W-1:0] count;
      check_entry[check] = '0;
      count = '0;
      if (check < int'(num_checks)) begin
        for (int gen = 0; gen < MAX_GENS; gen++) begin
          logic covered;
          covered = 1'b0;
          for (int slot = 0; slot < CODE_WEIGHT; slot++) begin
            if (slot < int'(gen_weight(gen)) && check_row[check][support_qubit(gen, slot)]) begin
              covered = 1'b1;
            end
          end
          if (covered && gen < int'(num_gens)) begin
            check_entry[check][BOL_C2G_GEN_LSB+int'(count)*BOL_GEN_W+:BOL_GEN_W] = BOL_GEN_W'(gen);
            count = count + 1'b1;
          end
        end
      end
      check_entry[check][0+:BOL_CHECK_GENS_W] = count;
    end
  end

  // Sequence reset and the code load
  // Reset lasts the first cycle. Every generator entry is written once, one a
  // cycle from the second, then every check entry, and the frame is cleared
  // as a code load does, before any round.
  logic [StepW-1:0] step = '0;
  logic rst_n;
  logic loading;
  logic load_done;

  always_ff @(posedge clk) begin
    if (step != StepW'(LoadSteps)) begin
      step <= step + 1'b1;
    end
  end

  // Hold the code chosen in the reset cycle
  always_ff @(posedge clk) begin
    if (step == '0) begin
      num_qubits   <= num_qubits_choice;
      num_gens     <= num_gens_choice;
      num_checks   <= num_checks_choice;
      code_weight  <= code_weight_choice;
      code_support <= code_support_choice;
      code_checks  <= code_checks_choice;
    end
  end

  assign rst_n = step != '0;
  assign loading = step >= StepW'(1) && step <= StepW'(2 * MAX_GENS);
  assign load_done = step == StepW'(LoadSteps);

  logic tbl_wr_valid;
  logic [1:0] tbl_wr_table;
  logic loading_checks;
  logic [BOL_QUBIT_W-1:0] tbl_wr_index;
  logic [BOL_ENTRY_W-1:0] tbl_wr_data;
  logic frame_clear;

  assign tbl_wr_valid = loading;
  assign loading_checks = step > StepW'(MAX_GENS);
  assign tbl_wr_table = loading_checks ? BOL_TABLE_CHECK : BOL_TABLE_GEN;
  assign tbl_wr_index = BOL_QUBIT_W'(loading_checks ? step - 1'b1 - StepW'(MAX_GENS) : step - 1'b1);
  assign tbl_wr_data = !loading ? '0 : loading_checks ?
      check_entry[tbl_wr_index[$clog2(MAX_GENS)-1:0]] : gen_entry[tbl_wr_index[$clog2(MAX_GENS)-1:0]];
  assign frame_clear = (step == StepW'(1)) || (load_done && frame_clear_request);

  // Lane under proof
  logic idle;
  logic tbl_clear_busy;
  logic cor_push;
  logic [BOL_AXIS_W-1:0] cor_beat;
  logic [1:0] cor_kind;
  logic ev_deadline_stop;

  bol_lane #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .num_qubits      (num_qubits),
      .num_gens        (num_gens),
      .num_checks      (num_checks),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_table    (tbl_wr_table),
      .tbl_wr_index    (tbl_wr_index),
      .tbl_wr_data     (tbl_wr_data),
      .tbl_clear       (1'b0),
      .tbl_clear_busy  (tbl_clear_busy),
      .frame_clear     (frame_clear),
      .round_start     (round_start),
      .round_kind      (round_kind),
      .round_number    (round_number),
      .round_params    (round_params),
      .round_elapsed   (round_elapsed),
      .round_syndrome  (round_syndrome),
      .idle            (idle),
      .cor_push        (cor_push),
      .cor_beat        (cor_beat),
      .cor_kind        (cor_kind),
      .cor_room        (cor_room),
      .ev_deadline_stop(ev_deadline_stop)
  );

  // Keep the inputs to the lane's interface rules
  // A round or a frame clear waits for the loaded code and an idle lane, and
  // the output FIFO never reports more room than its depth. A frame clear
  // holds off new rounds in the block, so the two never meet.
  always_comb begin
    round_after_load : assume (!round_start || (load_done && idle));
    clear_when_idle : assume (!frame_clear_request || (idle && !round_start));
    room_fits : assume (cor_room <= BOL_COR_FIFO_DEPTH);
  end

  // Syndrome of the frame under the code
  logic [MAX_GENS-1:0] frame_code_syndrome;

  always_comb begin
    for (int check = 0; check < MAX_GENS; check++) begin
      frame_code_syndrome[check] = ^(check_row[check] & u_lane.frame);
    end
  end

  // The tracker's frame syndrome is H times the frame
  // Together with the bound live_matches_frame this gives the first
  // invariant. The frame holds through reset, so the check starts at the
  // load's frame clear.
  always_ff @(posedge clk) begin
    if (step > StepW'(1)) begin
      frame_syndrome_is_code : assert (u_lane.frame_syndrome == frame_code_syndrome);
    end
  end

`ifdef FORMAL_REACH
  // Reach a selection that follows an applied commit
  // This check is meant to fail. The step of its trace shows how deep the
  // bound must be for the proof to cover a full commit and the rescoring
  // after it.
  logic commit_seen = 1'b0;

  // The reset cycle is skipped, since the commit's state is free until the
  // reset takes effect.
  always_ff @(posedge clk) begin
    if (rst_n && u_lane.commit_done) begin
      commit_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      no_selection_after_commit : assert (!(commit_seen && u_lane.sel_start));
    end
  end
`endif

endmodule
