// Collector dispatch queue and window

module bol_collector_dispatch (
    clk,
    rst_n,
    epoch_start,
    abort,
    epoch_active,
    push_lanes,
    push_gen,
    queue_room,
    adj_hold,
    adj_rd_en,
    adj_rd_index,
    disp_valid,
    disp_gen,
    idle
);

  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;
  parameter integer PROBES = 8;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Dispatch queue of probe vectors
  localparam integer QUEUE_DEPTH = (MAX_GENS < 64) ? 4 : 8;
  localparam integer QUEUE_PTR_W = (MAX_GENS < 64) ? 2 : 3;
  localparam integer QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam integer WINDOW = 2 * PROBES;
  localparam integer PAIRS = WINDOW * (WINDOW - 1) / 2;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [QUEUE_PTR_W-1:0] PTR_TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire epoch_start;
  // The port name abort is also a C library name, which the lint flags
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  input wire epoch_active;
  input wire [PROBES-1:0] push_lanes;
  input wire [PROBES*BOL_GEN_W-1:0] push_gen;
  output wire queue_room;
  input wire adj_hold;
  output wire [NUM_ENGINES-1:0] adj_rd_en;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES-1:0] disp_valid;
  output wire [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen;
  output wire idle;

  wire restart = epoch_start || abort;

  function [BOL_ADJ_BANK_W-1:0] adj_bank;
    input [BOL_GEN_W-1:0] gen;
    begin
      adj_bank = gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
    end
  endfunction

  // Banks of the grant's vector
  reg [PROBES*BOL_ADJ_BANK_W-1:0] push_bank;

  always @(*) begin : p_push_bank
    integer p;
    for (p = 0; p < PROBES; p = p + 1) begin
      push_bank[p*BOL_ADJ_BANK_W+:BOL_ADJ_BANK_W] = adj_bank(push_gen[p*BOL_GEN_W+:BOL_GEN_W]);
    end
  end

  // Queue and window state
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  reg queue_room_reg;
  reg [QUEUE_PTR_W-1:0] head_reg;
  reg [QUEUE_PTR_W-1:0] tail_reg;
  wire [QUEUE_PTR_W-1:0] head_second = head_reg + 1'b1;
  // Whether the queue holds one or two vectors, and whether each half of
  // the window holds an element, are kept in flops of their own, because
  // they steer every refill multiplexer.
  reg queue_one_reg;
  reg queue_two_reg;
  reg head_left_reg;
  reg second_left_reg;
  // Copies of the four flags for the bypass alone
  // The originals steer every refill multiplexer, and with that fan-out the
  // bypass and the slot writes behind it missed the clock in the full
  // build. The keep stops synthesis from joining a copy and its original.
  (* keep *) reg bypass_queue_one_reg;
  (* keep *) reg bypass_queue_two_reg;
  (* keep *) reg bypass_head_left_reg;
  (* keep *) reg bypass_second_left_reg;
  // Copies of the same flags for the bank selects alone, which start the
  // bank compares of the next window
  (* keep *) reg bank_queue_one_reg;
  (* keep *) reg bank_queue_two_reg;
  (* keep *) reg bank_head_left_reg;
  (* keep *) reg bank_second_left_reg;
  reg [WINDOW-1:0] window_valid_reg;
  reg [WINDOW*BOL_GEN_W-1:0] window_gen_reg;
  reg [WINDOW*BOL_ADJ_BANK_W-1:0] window_bank_reg;
  reg [PAIRS-1:0] window_same_reg;
  reg [WINDOW-1:0] take;
  wire [WINDOW-1:0] window_kept = window_valid_reg & ~take;

  // Pass the grant's vector to the window when the queue drains into it
  // The vector then skips the queue, which would add a cycle. Whether it
  // goes to the window or to the queue is decided from flops, because its
  // lanes settle late in the grant cycle and only feed the data and the
  // pointer updates.
  wire bypass_head = !bypass_head_left_reg && !bypass_second_left_reg && !bypass_queue_one_reg;
  wire bypass_second = (bypass_head_left_reg != bypass_second_left_reg) && !bypass_queue_one_reg ||
      !bypass_head_left_reg && !bypass_second_left_reg && bypass_queue_one_reg &&
      !bypass_queue_two_reg;
  wire bypass = bypass_head || bypass_second;
  wire push_accept = |push_lanes && !bypass;
  wire slot_write = queue_room_reg && !bypass;
  wire [QUEUE_DEPTH*PROBES-1:0] slot_lanes;
  wire [QUEUE_DEPTH*PROBES*BOL_GEN_W-1:0] slot_gen;
  wire [QUEUE_DEPTH*PROBES*BOL_ADJ_BANK_W-1:0] slot_bank;

  // Queue slots, each a vector of one probe cycle
  // The tail slot is written whenever the queue has room, and becomes part
  // of the queue only if the grant added a lane. A slot's lanes are read
  // only while the queue count covers it, so they need no reset.
  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_queue_slot
      reg [PROBES-1:0] lanes_reg;
      reg [PROBES*BOL_GEN_W-1:0] gen_reg;
      reg [PROBES*BOL_ADJ_BANK_W-1:0] bank_reg;

      always @(posedge clk) begin
        if (slot_write && tail_reg == slot) begin
          lanes_reg <= push_lanes;
          gen_reg   <= push_gen;
          bank_reg  <= push_bank;
        end
      end

      assign slot_lanes[slot*PROBES+:PROBES] = lanes_reg;
      assign slot_gen[slot*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W] = gen_reg;
      assign slot_bank[slot*PROBES*BOL_ADJ_BANK_W+:PROBES*BOL_ADJ_BANK_W] = bank_reg;
    end
  endgenerate

  // Read the two oldest vectors of the queue
  reg [PROBES-1:0] queue_first_lanes;
  reg [PROBES-1:0] queue_second_lanes;
  reg [PROBES*BOL_GEN_W-1:0] queue_first_gen;
  reg [PROBES*BOL_GEN_W-1:0] queue_second_gen;
  reg [PROBES*BOL_ADJ_BANK_W-1:0] queue_first_bank;
  reg [PROBES*BOL_ADJ_BANK_W-1:0] queue_second_bank;

  always @(*) begin : p_queue_read
    integer q;
    reg first_hit;
    reg second_hit;
    queue_first_lanes = {PROBES{1'b0}};
    queue_second_lanes = {PROBES{1'b0}};
    queue_first_gen = {PROBES * BOL_GEN_W{1'b0}};
    queue_second_gen = {PROBES * BOL_GEN_W{1'b0}};
    queue_first_bank = {PROBES * BOL_ADJ_BANK_W{1'b0}};
    queue_second_bank = {PROBES * BOL_ADJ_BANK_W{1'b0}};
    for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
      first_hit = head_reg == q[QUEUE_PTR_W-1:0];
      second_hit = head_second == q[QUEUE_PTR_W-1:0];
      queue_first_lanes = queue_first_lanes | ({PROBES{first_hit}} & slot_lanes[q*PROBES+:PROBES]);
      queue_second_lanes = queue_second_lanes |
          ({PROBES{second_hit}} & slot_lanes[q*PROBES+:PROBES]);
      queue_first_gen = queue_first_gen | ({PROBES * BOL_GEN_W{first_hit}} &
          slot_gen[q*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W]);
      queue_second_gen = queue_second_gen | ({PROBES * BOL_GEN_W{second_hit}} &
          slot_gen[q*PROBES*BOL_GEN_W+:PROBES*BOL_GEN_W]);
      queue_first_bank = queue_first_bank | ({PROBES * BOL_ADJ_BANK_W{first_hit}} &
          slot_bank[q*PROBES*BOL_ADJ_BANK_W+:PROBES*BOL_ADJ_BANK_W]);
      queue_second_bank = queue_second_bank | ({PROBES * BOL_ADJ_BANK_W{second_hit}} &
          slot_bank[q*PROBES*BOL_ADJ_BANK_W+:PROBES*BOL_ADJ_BANK_W]);
    end
  end

  // Refill the empty halves of the window
  // The window holds the head vector and the one behind it, with the bank
  // of every element and whether each pair of elements shares a bank, so
  // the pick starts from flops. Emptiness is read from the flops rather
  // than from this cycle's pick, so a vector leaves the window in the cycle
  // after its last element goes.
  reg [PROBES-1:0] head_next_valid;
  reg [PROBES-1:0] second_next_valid;
  reg [PROBES*BOL_GEN_W-1:0] head_next_gen;
  reg [PROBES*BOL_GEN_W-1:0] second_next_gen;
  reg [PROBES*BOL_ADJ_BANK_W-1:0] head_next_bank;
  reg [PROBES*BOL_ADJ_BANK_W-1:0] second_next_bank;
  reg [1:0] queue_pops;

  always @(*) begin : p_window_next
    if (head_left_reg) begin
      head_next_valid = window_kept[PROBES-1:0];
      head_next_gen   = window_gen_reg[PROBES*BOL_GEN_W-1:0];
    end else if (second_left_reg) begin
      head_next_valid = window_kept[WINDOW-1:PROBES];
      head_next_gen   = window_gen_reg[WINDOW*BOL_GEN_W-1:PROBES*BOL_GEN_W];
    end else if (queue_one_reg) begin
      head_next_valid = queue_first_lanes;
      head_next_gen   = queue_first_gen;
    end else begin
      head_next_valid = push_lanes;
      head_next_gen   = push_gen;
    end
    if (head_left_reg && second_left_reg) begin
      second_next_valid = window_kept[WINDOW-1:PROBES];
      second_next_gen   = window_gen_reg[WINDOW*BOL_GEN_W-1:PROBES*BOL_GEN_W];
      queue_pops        = 2'd0;
    end else if (queue_two_reg && !head_left_reg && !second_left_reg) begin
      second_next_valid = queue_second_lanes;
      second_next_gen   = queue_second_gen;
      queue_pops        = 2'd2;
    end else if (queue_one_reg && (head_left_reg || second_left_reg)) begin
      second_next_valid = queue_first_lanes;
      second_next_gen   = queue_first_gen;
      queue_pops        = 2'd1;
    end else begin
      second_next_valid = push_lanes & {PROBES{bypass_second}};
      second_next_gen   = push_gen;
      queue_pops        = {1'b0, queue_one_reg};
    end
  end

  // Pick the banks of the next window, as above
  always @(*) begin : p_window_next_bank
    if (bank_head_left_reg) begin
      head_next_bank = window_bank_reg[PROBES*BOL_ADJ_BANK_W-1:0];
    end else if (bank_second_left_reg) begin
      head_next_bank = window_bank_reg[WINDOW*BOL_ADJ_BANK_W-1:PROBES*BOL_ADJ_BANK_W];
    end else if (bank_queue_one_reg) begin
      head_next_bank = queue_first_bank;
    end else begin
      head_next_bank = push_bank;
    end
    if (bank_head_left_reg && bank_second_left_reg) begin
      second_next_bank = window_bank_reg[WINDOW*BOL_ADJ_BANK_W-1:PROBES*BOL_ADJ_BANK_W];
    end else if (bank_queue_two_reg && !bank_head_left_reg && !bank_second_left_reg) begin
      second_next_bank = queue_second_bank;
    end else if (bank_queue_one_reg && (bank_head_left_reg || bank_second_left_reg)) begin
      second_next_bank = queue_first_bank;
    end else begin
      second_next_bank = push_bank;
    end
  end

  // Compare the banks of the next window
  wire [WINDOW*BOL_GEN_W-1:0] window_next_gen = {second_next_gen, head_next_gen};
  wire [WINDOW*BOL_ADJ_BANK_W-1:0] window_next_bank = {second_next_bank, head_next_bank};
  reg [PAIRS-1:0] window_next_same;

  always @(*) begin : p_window_same
    integer i;
    integer j;
    for (i = 1; i < WINDOW; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        window_next_same[i*(i-1)/2+j] = window_next_bank[i*BOL_ADJ_BANK_W+:BOL_ADJ_BANK_W] ==
            window_next_bank[j*BOL_ADJ_BANK_W+:BOL_ADJ_BANK_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      window_valid_reg <= {WINDOW{1'b0}};
      head_left_reg <= 1'b0;
      second_left_reg <= 1'b0;
      bypass_head_left_reg <= 1'b0;
      bypass_second_left_reg <= 1'b0;
      bank_head_left_reg <= 1'b0;
      bank_second_left_reg <= 1'b0;
    end else begin
      window_valid_reg <= {second_next_valid, head_next_valid};
      head_left_reg <= |head_next_valid;
      second_left_reg <= |second_next_valid;
      bypass_head_left_reg <= |head_next_valid;
      bypass_second_left_reg <= |second_next_valid;
      bank_head_left_reg <= |head_next_valid;
      bank_second_left_reg <= |second_next_valid;
    end
  end

  always @(posedge clk) begin
    window_gen_reg  <= window_next_gen;
    window_bank_reg <= window_next_bank;
    window_same_reg <= window_next_same;
  end

  // Pick up to one generator per engine from distinct banks
  // An element is eligible when no earlier valid element shares its bank,
  // so the first NUM_ENGINES eligible elements never collide. The eligible
  // elements ahead of each one are counted by a parallel prefix of
  // thermometer codes that saturate at NUM_ENGINES, because a binary count
  // over the window did not fit in the cycle.
  wire request_free = !adj_hold;
  reg [WINDOW-1:0] eligible;
  reg [WINDOW*NUM_ENGINES-1:0] ahead;
  reg [NUM_ENGINES-1:0] pick_valid;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] pick_gen;

  // Sum of two saturating counts, bit k set for a count above k
  function [NUM_ENGINES-1:0] count_join;
    input [NUM_ENGINES-1:0] low;
    input [NUM_ENGINES-1:0] high;
    integer k;
    integer m;
    begin
      for (k = 0; k < NUM_ENGINES; k = k + 1) begin
        count_join[k] = low[k] | high[k];
        for (m = 0; m < k; m = m + 1) begin
          count_join[k] = count_join[k] | low[m] & high[k-1-m];
        end
      end
    end
  endfunction

  always @(*) begin : p_eligible
    integer i;
    integer j;
    eligible[0] = window_valid_reg[0];
    for (i = 1; i < WINDOW; i = i + 1) begin
      eligible[i] = window_valid_reg[i];
      for (j = 0; j < i; j = j + 1) begin
        if (window_valid_reg[j] && window_same_reg[i*(i-1)/2+j]) begin
          eligible[i] = 1'b0;
        end
      end
    end
  end

  always @(*) begin : p_rank
    integer i;
    integer span;
    reg [WINDOW*NUM_ENGINES-1:0] scan;
    reg [WINDOW*NUM_ENGINES-1:0] scan_next;
    scan = {WINDOW * NUM_ENGINES{1'b0}};
    for (i = 0; i < WINDOW; i = i + 1) begin
      scan[i*NUM_ENGINES] = eligible[i];
    end
    for (span = 1; span < WINDOW; span = span * 2) begin
      scan_next = scan;
      for (i = span; i < WINDOW; i = i + 1) begin
        scan_next[i*NUM_ENGINES+:NUM_ENGINES] =
            count_join(scan[(i-span)*NUM_ENGINES+:NUM_ENGINES], scan[i*NUM_ENGINES+:NUM_ENGINES]);
      end
      scan = scan_next;
    end
    ahead = {scan[(WINDOW-1)*NUM_ENGINES-1:0], {NUM_ENGINES{1'b0}}};
  end

  always @(*) begin : p_dispatch_pick
    integer i;
    integer e;
    reg [NUM_ENGINES:0] at_least;
    reg chosen;
    pick_valid = {NUM_ENGINES{1'b0}};
    pick_gen   = {NUM_ENGINES * BOL_GEN_W{1'b0}};
    for (i = 0; i < WINDOW; i = i + 1) begin
      at_least = {ahead[i*NUM_ENGINES+:NUM_ENGINES], 1'b1};
      take[i]  = eligible[i] && !at_least[NUM_ENGINES] && request_free && epoch_active;
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        chosen = take[i] && at_least[e] && !at_least[e+1];
        pick_valid[e] = pick_valid[e] || chosen;
        pick_gen[e*BOL_GEN_W+:BOL_GEN_W] = pick_gen[e*BOL_GEN_W+:BOL_GEN_W] |
            ({BOL_GEN_W{chosen}} & window_gen_reg[i*BOL_GEN_W+:BOL_GEN_W]);
      end
    end
  end

  // Move the queue pointers
  // The room and fill flags of the next cycle are worked out here, both with
  // and without the grant's push, so that the grant reads the room from a
  // flop.
  wire [QUEUE_COUNT_W-1:0] count_popped = queue_count_reg - {{(QUEUE_COUNT_W - 2) {1'b0}}, queue_pops};

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      head_reg <= {QUEUE_PTR_W{1'b0}};
      tail_reg <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
      queue_room_reg <= 1'b1;
      queue_one_reg <= 1'b0;
      queue_two_reg <= 1'b0;
      bypass_queue_one_reg <= 1'b0;
      bypass_queue_two_reg <= 1'b0;
      bank_queue_one_reg <= 1'b0;
      bank_queue_two_reg <= 1'b0;
    end else begin
      if (push_accept) begin
        tail_reg <= tail_reg + 1'b1;
      end
      head_reg <= head_reg + (queue_pops[1] ? PTR_TWO : {{(QUEUE_PTR_W - 1) {1'b0}}, queue_pops[0]});
      queue_count_reg <= push_accept ? count_popped + COUNT_ONE : count_popped;
      queue_room_reg <= push_accept ? count_popped != QUEUE_FULL - COUNT_ONE : count_popped != QUEUE_FULL;
      queue_one_reg <= push_accept || count_popped != {QUEUE_COUNT_W{1'b0}};
      queue_two_reg <= push_accept ? count_popped != {QUEUE_COUNT_W{1'b0}} : count_popped > COUNT_ONE;
      bypass_queue_one_reg <= push_accept || count_popped != {QUEUE_COUNT_W{1'b0}};
      bypass_queue_two_reg <= push_accept ? count_popped != {QUEUE_COUNT_W{1'b0}} :
          count_popped > COUNT_ONE;
      bank_queue_one_reg <= push_accept || count_popped != {QUEUE_COUNT_W{1'b0}};
      bank_queue_two_reg <= push_accept ? count_popped != {QUEUE_COUNT_W{1'b0}} :
          count_popped > COUNT_ONE;
    end
  end

  // Adjacency reads, registered, held while another reader owns the banks
  reg [NUM_ENGINES-1:0] request_valid_reg;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] request_gen_reg;
  reg [NUM_ENGINES-1:0] disp_valid_reg;
  reg [NUM_ENGINES*BOL_GEN_W-1:0] disp_gen_reg;
  wire [NUM_ENGINES-1:0] issue = request_valid_reg & {NUM_ENGINES{request_free && !abort}};

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      request_valid_reg <= {NUM_ENGINES{1'b0}};
    end else if (request_free) begin
      request_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (request_free) begin
      request_gen_reg <= pick_gen;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      disp_valid_reg <= {NUM_ENGINES{1'b0}};
    end else begin
      disp_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    disp_gen_reg <= request_gen_reg;
  end

  assign queue_room = queue_room_reg;
  assign adj_rd_en = issue;
  assign adj_rd_index = request_gen_reg;
  assign disp_valid = disp_valid_reg;
  assign disp_gen = disp_gen_reg;
  assign idle = queue_count_reg == {QUEUE_COUNT_W{1'b0}} &&
      window_valid_reg == {WINDOW{1'b0}} &&
      request_valid_reg == {NUM_ENGINES{1'b0}};

endmodule
