// Syndrome ingest

module bol_syn_ingest (
    clk,
    rst_n,
    s_axis_syn_tdata,
    s_axis_syn_tlast,
    s_axis_syn_tuser,
    s_axis_syn_tvalid,
    s_axis_syn_tready,
    params,
    code_valid,
    ingest_hold,
    num_qubits,
    x_checks,
    z_checks,
    empty,
    round_valid,
    round_take,
    round_kind,
    round_number,
    round_params,
    round_elapsed,
    round_buffer,
    round_syn_x,
    round_syn_z,
    round_data_x,
    round_data_z,
    ev_round,
    ev_overrun,
    ev_framing,
    ev_no_code,
    soft_valid_x,
    soft_valid_z,
    soft_buffer,
    soft_index,
    soft_data
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer HAS_READOUT = 0;
  parameter integer HAS_SOFT = 0;

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BOL_AXIS_W-1:0] s_axis_syn_tdata;
  input wire s_axis_syn_tlast;
  input wire [BOL_SYN_USER_W-1:0] s_axis_syn_tuser;
  input wire s_axis_syn_tvalid;
  output wire s_axis_syn_tready;
  input wire [BOL_PARAMS_W-1:0] params;
  input wire code_valid;
  input wire ingest_hold;
  input wire [BOL_NQ_W-1:0] num_qubits;
  input wire [BOL_NG_W-1:0] x_checks;
  input wire [BOL_NG_W-1:0] z_checks;
  output wire empty;
  output wire round_valid;
  input wire round_take;
  output wire [2-1:0] round_kind;
  output wire [BOL_ROUND_W-1:0] round_number;
  output wire [BOL_PARAMS_W-1:0] round_params;
  output wire [BOL_CYCLES_W-1:0] round_elapsed;
  output wire round_buffer;
  output wire [MAX_GENS-1:0] round_syn_x;
  output wire [MAX_GENS-1:0] round_syn_z;
  output wire [MAX_QUBITS-1:0] round_data_x;
  output wire [MAX_QUBITS-1:0] round_data_z;
  output wire ev_round;
  output wire ev_overrun;
  output wire ev_framing;
  output wire ev_no_code;
  output wire soft_valid_x;
  output wire soft_valid_z;
  output wire soft_buffer;
  output wire [BOL_SOFT_INDEX_W-1:0] soft_index;
  output wire [BOL_AXIS_W-1:0] soft_data;

  // Buffer geometry
  // A readout build keeps a lane's data qubits where its syndrome goes, so
  // each buffer part takes the wider of the two.
  localparam integer BUFFERS = 2;
  localparam integer KIND_W = 2;
  localparam integer WORD_W = BOL_AXIS_W;
  localparam integer WORD_INDEX_W = 6;
  localparam integer DATA_W = ((HAS_READOUT != 0) && (MAX_QUBITS > MAX_GENS)) ? MAX_QUBITS :
      MAX_GENS;
  localparam integer WORDS = (DATA_W + WORD_W - 1) / WORD_W;
  localparam integer PART_BEATS_W = BOL_NQ_W - WORD_INDEX_W + 1;
  localparam integer BEAT_W = PART_BEATS_W + 1;
  localparam [BEAT_W-1:0] BEAT_LIMIT = {BEAT_W{1'b1}};
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [PART_BEATS_W-1:0] PART_ONE = 1;
  localparam [BOL_CYCLES_W-1:0] ELAPSED_LIMIT = {BOL_CYCLES_W{1'b1}};
  localparam [BOL_CYCLES_W-1:0] ELAPSED_ONE = 1;

  // Frame geometry, one cycle behind the inputs
  reg [BEAT_W-1:0] syndrome_last_beat_reg;
  reg [BEAT_W-1:0] readout_last_beat_reg;
  reg x_some_reg;
  reg z_some_reg;
  reg data_some_reg;
  reg x_one_reg;
  reg z_one_reg;
  reg data_one_reg;
  reg [WORD_W-1:0] x_tail_mask_reg;
  reg [WORD_W-1:0] z_tail_mask_reg;
  reg [WORD_W-1:0] data_tail_mask_reg;

  // Position of the beat at beat_count_reg inside a frame
  reg frame_in_x_reg;
  reg frame_in_z_reg;
  reg [PART_BEATS_W-1:0] z_word_reg;
  reg [WORD_W-1:0] x_frame_mask_reg;
  reg [WORD_W-1:0] z_frame_mask_reg;

  // Frame reception
  reg in_frame_reg;
  reg in_frame_next;
  reg [BEAT_W-1:0] beat_count_reg;
  reg [BEAT_W-1:0] beat_count_next;
  reg frame_no_code_reg;
  reg frame_readout_reg;
  reg overrun_seen_reg;
  reg overrun_seen_next;
  reg [BOL_ROUND_W-1:0] round_count_reg;

  // Buffer ring
  reg fill_select_reg;
  reg head_select_reg;
  reg [BUFFERS-1:0] busy_reg;
  reg [BUFFERS-1:0] busy_next;
  reg [BUFFERS-1:0] full_reg;
  reg [BUFFERS-1:0] full_next;

  // Buffer contents
  reg [BUFFERS*KIND_W-1:0] kind_reg;
  reg [BUFFERS*BOL_ROUND_W-1:0] number_reg;
  reg [BUFFERS*BOL_PARAMS_W-1:0] params_reg;
  reg [BUFFERS*BOL_CYCLES_W-1:0] elapsed_reg;
  reg [BUFFERS*DATA_W-1:0] x_part_reg;
  reg [BUFFERS*DATA_W-1:0] z_part_reg;

  // Events
  reg ev_round_reg;
  reg ev_overrun_reg;
  reg ev_framing_reg;
  reg ev_no_code_reg;

  wire [PART_BEATS_W-1:0] x_beats_now;
  wire [PART_BEATS_W-1:0] z_beats_now;
  wire [PART_BEATS_W-1:0] data_beats_now;
  wire [WORD_W-1:0] x_tail_mask_now;
  wire [WORD_W-1:0] z_tail_mask_now;
  wire [WORD_W-1:0] data_tail_mask_now;
  wire readout_layout;
  wire x_first_last;
  wire z_first_last;
  wire [WORD_W-1:0] x_part_tail_mask;
  wire [WORD_W-1:0] z_part_tail_mask;
  wire [BEAT_W-1:0] frame_last_beat;
  wire tready;
  wire beat_fire;
  wire first_fire;
  wire last_fire;
  wire take_fire;
  wire blocked_by_full;
  wire [BEAT_W-1:0] beat_index;
  wire [BEAT_W-1:0] count_ahead;
  wire syndrome_in_x;
  wire syndrome_in_z;
  wire [BEAT_W-1:0] syndrome_z_word;
  wire [WORD_W-1:0] syndrome_x_mask;
  wire [WORD_W-1:0] syndrome_z_mask;
  wire readout_in_x;
  wire readout_in_z;
  wire [BEAT_W-1:0] readout_z_word;
  wire [WORD_W-1:0] readout_x_mask;
  wire [WORD_W-1:0] readout_z_mask;
  wire frame_in_x;
  wire frame_in_z;
  wire first_in_x;
  wire first_in_z;
  wire in_x_part;
  wire in_z_part;
  wire [PART_BEATS_W-1:0] x_word;
  wire [PART_BEATS_W-1:0] z_word;
  // A build with fewer than 64 generators and no readout uses only the low
  // bits of a beat.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] x_beat_data;
  wire [WORD_W-1:0] z_beat_data;
  wire [WORD_W-1:0] x_frame_data;
  wire [WORD_W-1:0] z_frame_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire frame_no_code;
  wire frame_readout;
  wire [DATA_W-1:0] head_x_part;
  wire [DATA_W-1:0] head_z_part;
  wire length_ok;
  reg [KIND_W-1:0] frame_kind;
  wire [BEAT_W-1:0] syndrome_frame_last_beat;
  wire [BOL_PARAMS_W-1:0] params_latched;

  // Soft section
  wire frame_soft_select;
  wire [BEAT_W-1:0] soft_last_beat;

  // Count beats per part
  function [PART_BEATS_W-1:0] part_beats;
    input [BOL_NQ_W-1:0] bits;
    begin
      part_beats = {1'b0, bits[BOL_NQ_W-1:WORD_INDEX_W]} +
          {{(PART_BEATS_W - 1) {1'b0}}, |bits[WORD_INDEX_W-1:0]};
    end
  endfunction

  // Keep the bits of a part's last word
  function [WORD_W-1:0] tail_mask;
    input [WORD_INDEX_W-1:0] used;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        tail_mask[bit_index] = (used == {WORD_INDEX_W{1'b0}}) || (bit_index < used);
      end
    end
  endfunction

  // Precompute frame geometry
  // The registered copy lags the geometry inputs by a cycle. They change only
  // in load mode, while the ingest is held and no frame is in progress.
  assign x_beats_now = part_beats({1'b0, x_checks});
  assign z_beats_now = part_beats({1'b0, z_checks});
  assign data_beats_now = part_beats(num_qubits);
  assign x_tail_mask_now = tail_mask(x_checks[WORD_INDEX_W-1:0]);
  assign z_tail_mask_now = tail_mask(z_checks[WORD_INDEX_W-1:0]);
  assign data_tail_mask_now = tail_mask(num_qubits[WORD_INDEX_W-1:0]);

  always @(posedge clk) begin
    syndrome_last_beat_reg <= {1'b0, x_beats_now} + {1'b0, z_beats_now} - BEAT_ONE;
    readout_last_beat_reg <= {data_beats_now, 1'b0} - BEAT_ONE;
    x_some_reg <= x_beats_now != {PART_BEATS_W{1'b0}};
    z_some_reg <= z_beats_now != {PART_BEATS_W{1'b0}};
    data_some_reg <= data_beats_now != {PART_BEATS_W{1'b0}};
    x_one_reg <= x_beats_now == PART_ONE;
    z_one_reg <= z_beats_now == PART_ONE;
    data_one_reg <= data_beats_now == PART_ONE;
    x_tail_mask_reg <= x_tail_mask_now;
    z_tail_mask_reg <= z_tail_mask_now;
    data_tail_mask_reg <= data_tail_mask_now;
  end

  // Pick the layout of the frame
  // Both parts of a readout frame carry n data bits. Without a readout
  // decoder the frame is refused anyway, so it keeps the syndrome layout.
  assign readout_layout = (HAS_READOUT != 0) & frame_readout;
  assign x_part_tail_mask = readout_layout ? data_tail_mask_reg : x_tail_mask_reg;
  assign z_part_tail_mask = readout_layout ? data_tail_mask_reg : z_tail_mask_reg;
  assign frame_last_beat = readout_layout ? readout_last_beat_reg : syndrome_frame_last_beat;

  // A soft frame carries its soft section after the syndrome. A first beat
  // takes the SOFT bit from the parameters, which come from a register, and
  // leaves the readout flag to the mux above. A soft frame is never one beat
  // long, so the readout flag is not needed here.
  assign syndrome_frame_last_beat = frame_soft_select ? soft_last_beat : syndrome_last_beat_reg;

  // Handshakes
  // Gate ready with the reset input, because the registered state only
  // reaches its reset value at the end of the first reset cycle.
  assign tready = rst_n & (in_frame_reg | (~busy_reg[fill_select_reg] & ~ingest_hold));
  assign beat_fire = s_axis_syn_tvalid & tready;
  assign first_fire = beat_fire & ~in_frame_reg;
  assign last_fire = beat_fire & s_axis_syn_tlast;
  assign take_fire = round_take & full_reg[head_select_reg];

  // Place the beat in its part
  // Only a first beat takes its layout from the input, and a first beat is
  // always word 0 of its part. Later beats take their part, word and pad
  // mask from registers that follow the beat count, so the part arithmetic
  // stays off the paths into the buffer enables.
  assign beat_index = in_frame_reg ? beat_count_reg : {BEAT_W{1'b0}};
  assign frame_in_x = frame_in_x_reg;
  assign frame_in_z = frame_in_z_reg;
  assign first_in_x = readout_layout ? data_some_reg : x_some_reg;
  assign first_in_z = ~first_in_x & (readout_layout ? data_some_reg : z_some_reg);
  assign in_x_part = in_frame_reg ? frame_in_x : first_in_x;
  assign in_z_part = in_frame_reg ? frame_in_z : first_in_z;
  assign x_word = beat_index[PART_BEATS_W-1:0];
  assign z_word = in_frame_reg ? z_word_reg : {PART_BEATS_W{1'b0}};

  // Work out the position of the next beat
  // Both layouts are worked out from registers, and the accepted beat's own
  // layout picks one, so only that pick lies on the paths from the stream
  // inputs. The registers then hold the part, word and pad mask of the beat
  // at beat_count_reg until the next beat. They are read only inside a
  // frame, whose first beat loads them, so they need no reset.
  assign count_ahead = (beat_index == BEAT_LIMIT) ? BEAT_LIMIT : beat_index + BEAT_ONE;

  assign syndrome_in_x = count_ahead < {1'b0, x_beats_now};
  assign syndrome_z_word = count_ahead - {1'b0, x_beats_now};
  assign syndrome_in_z = ~syndrome_in_x & (syndrome_z_word < {1'b0, z_beats_now});
  assign syndrome_x_mask = (count_ahead[PART_BEATS_W-1:0] == x_beats_now - PART_ONE) ?
      x_tail_mask_now : {WORD_W{1'b1}};
  assign syndrome_z_mask = (syndrome_z_word[PART_BEATS_W-1:0] == z_beats_now - PART_ONE) ?
      z_tail_mask_now : {WORD_W{1'b1}};

  assign readout_in_x = count_ahead < {1'b0, data_beats_now};
  assign readout_z_word = count_ahead - {1'b0, data_beats_now};
  assign readout_in_z = ~readout_in_x & (readout_z_word < {1'b0, data_beats_now});
  assign readout_x_mask = (count_ahead[PART_BEATS_W-1:0] == data_beats_now - PART_ONE) ?
      data_tail_mask_now : {WORD_W{1'b1}};
  assign readout_z_mask = (readout_z_word[PART_BEATS_W-1:0] == data_beats_now - PART_ONE) ?
      data_tail_mask_now : {WORD_W{1'b1}};

  always @(posedge clk) begin
    if (beat_fire) begin
      frame_in_x_reg <= readout_layout ? readout_in_x : syndrome_in_x;
      frame_in_z_reg <= readout_layout ? readout_in_z : syndrome_in_z;
      z_word_reg <= readout_layout ? readout_z_word[PART_BEATS_W-1:0] :
          syndrome_z_word[PART_BEATS_W-1:0];
      x_frame_mask_reg <= readout_layout ? readout_x_mask : syndrome_x_mask;
      z_frame_mask_reg <= readout_layout ? readout_z_mask : syndrome_z_mask;
    end
  end

  // Mask the pad bits
  // A first beat is the last word of its part if the part has one beat
  assign x_first_last = readout_layout ? data_one_reg : x_one_reg;
  assign z_first_last = readout_layout ? data_one_reg : z_one_reg;
  assign x_beat_data = in_frame_reg ? x_frame_data :
      s_axis_syn_tdata & (x_first_last ? x_part_tail_mask : {WORD_W{1'b1}});
  assign z_beat_data = in_frame_reg ? z_frame_data :
      s_axis_syn_tdata & (z_first_last ? z_part_tail_mask : {WORD_W{1'b1}});

  // The same data inside a frame, from the registered masks alone
  // A first beat is always word 0 of its part, so the words after it are
  // written only inside a frame and take these. That keeps
  // s_axis_syn_tuser, from which a first beat takes its layout, off their
  // data inputs, and leaves it on word 0's alone.
  assign x_frame_data = s_axis_syn_tdata & x_frame_mask_reg;
  assign z_frame_data = s_axis_syn_tdata & z_frame_mask_reg;

  // Classify the frame
  assign frame_no_code = in_frame_reg ? frame_no_code_reg : ~code_valid;
  assign frame_readout = in_frame_reg ? frame_readout_reg : s_axis_syn_tuser[0];
  assign length_ok = beat_index == frame_last_beat;

  always @* begin
    if (frame_no_code) begin
      frame_kind = BOL_ROUND_NO_CODE;
    end else if (!length_ok) begin
      frame_kind = BOL_ROUND_FRAMING;
    end else if (frame_readout) begin
      frame_kind = (HAS_READOUT != 0) ? BOL_ROUND_READOUT : BOL_ROUND_FRAMING;
    end else begin
      frame_kind = BOL_ROUND_DECODE;
    end
  end

  // Overrun, once per held-off frame
  assign blocked_by_full = ~in_frame_reg & s_axis_syn_tvalid &
      busy_reg[fill_select_reg] & ~ingest_hold;

  // Frame state
  always @* begin
    in_frame_next = in_frame_reg;
    beat_count_next = beat_count_reg;
    overrun_seen_next = overrun_seen_reg | blocked_by_full;

    if (beat_fire) begin
      in_frame_next   = ~s_axis_syn_tlast;
      beat_count_next = count_ahead;
    end
    if (first_fire) begin
      overrun_seen_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      beat_count_reg <= {BEAT_W{1'b0}};
      overrun_seen_reg <= 1'b0;
      round_count_reg <= {BOL_ROUND_W{1'b0}};
      frame_no_code_reg <= 1'b0;
      frame_readout_reg <= 1'b0;
    end else begin
      in_frame_reg <= in_frame_next;
      beat_count_reg <= beat_count_next;
      overrun_seen_reg <= overrun_seen_next;
      if (first_fire) begin
        round_count_reg   <= round_count_reg + {{(BOL_ROUND_W - 1) {1'b0}}, 1'b1};
        frame_no_code_reg <= ~code_valid;
        frame_readout_reg <= s_axis_syn_tuser[0];
      end
    end
  end

  // Buffer ring
  always @* begin
    busy_next = busy_reg;
    full_next = full_reg;
    if (first_fire) begin
      busy_next[fill_select_reg] = 1'b1;
    end
    if (last_fire) begin
      full_next[fill_select_reg] = 1'b1;
    end
    if (take_fire) begin
      busy_next[head_select_reg] = 1'b0;
      full_next[head_select_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_select_reg <= 1'b0;
      head_select_reg <= 1'b0;
      busy_reg <= {BUFFERS{1'b0}};
      full_reg <= {BUFFERS{1'b0}};
    end else begin
      busy_reg <= busy_next;
      full_reg <= full_next;
      if (last_fire) begin
        fill_select_reg <= ~fill_select_reg;
      end
      if (take_fire) begin
        head_select_reg <= ~head_select_reg;
      end
    end
  end

  genvar buffer_index;
  genvar word_index;
  generate
    for (buffer_index = 0; buffer_index < BUFFERS; buffer_index = buffer_index + 1) begin : g_buffer
      localparam integer KIND_LSB = buffer_index * KIND_W;
      localparam integer NUMBER_LSB = buffer_index * BOL_ROUND_W;
      localparam integer PARAMS_LSB = buffer_index * BOL_PARAMS_W;
      localparam integer ELAPSED_LSB = buffer_index * BOL_CYCLES_W;
      wire filling;
      wire [BOL_CYCLES_W-1:0] elapsed;
      assign filling = fill_select_reg == buffer_index;
      assign elapsed = elapsed_reg[ELAPSED_LSB+:BOL_CYCLES_W];

      // Latch round fields at the first and last beats
      always @(posedge clk) begin
        if (!rst_n) begin
          number_reg[NUMBER_LSB+:BOL_ROUND_W] <= {BOL_ROUND_W{1'b0}};
          kind_reg[KIND_LSB+:KIND_W] <= BOL_ROUND_DECODE;
        end else begin
          if (first_fire && filling) begin
            number_reg[NUMBER_LSB+:BOL_ROUND_W] <= round_count_reg;
          end
          if (last_fire && filling) begin
            kind_reg[KIND_LSB+:KIND_W] <= frame_kind;
          end
        end
      end

      always @(posedge clk) begin
        if (first_fire && filling) begin
          params_reg[PARAMS_LSB+:BOL_PARAMS_W] <= params_latched;
        end
      end

      // Count cycles since the last beat
      always @(posedge clk) begin
        if (!rst_n) begin
          elapsed_reg[ELAPSED_LSB+:BOL_CYCLES_W] <= {BOL_CYCLES_W{1'b0}};
        end else if (last_fire && filling) begin
          elapsed_reg[ELAPSED_LSB+:BOL_CYCLES_W] <= {BOL_CYCLES_W{1'b0}};
        end else if (full_reg[buffer_index] && elapsed != ELAPSED_LIMIT) begin
          elapsed_reg[ELAPSED_LSB+:BOL_CYCLES_W] <= elapsed + ELAPSED_ONE;
        end
      end

      // Store syndrome and data words
      // The first beat zeroes the whole buffer, so words that the frame does
      // not reach hold no bits of an earlier round.
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
        localparam integer WORD_LSB = buffer_index * DATA_W + word_index * WORD_W;
        localparam integer WORD_BITS = (DATA_W - word_index * WORD_W < WORD_W) ?
            DATA_W - word_index * WORD_W : WORD_W;
        wire x_hit;
        wire z_hit;
        wire [WORD_BITS-1:0] x_data;
        wire [WORD_BITS-1:0] z_data;

        if (word_index == 0) begin : g_first
          assign x_hit  = in_x_part & (x_word == word_index);
          assign z_hit  = in_z_part & (z_word == word_index);
          assign x_data = x_beat_data[WORD_BITS-1:0];
          assign z_data = z_beat_data[WORD_BITS-1:0];
        end else begin : g_later
          assign x_hit  = in_frame_reg & frame_in_x & (x_word == word_index);
          assign z_hit  = in_frame_reg & frame_in_z & (z_word == word_index);
          assign x_data = x_frame_data[WORD_BITS-1:0];
          assign z_data = z_frame_data[WORD_BITS-1:0];
        end

        always @(posedge clk) begin
          if (beat_fire && filling) begin
            if (x_hit) begin
              x_part_reg[WORD_LSB+:WORD_BITS] <= x_data;
            end else if (first_fire) begin
              x_part_reg[WORD_LSB+:WORD_BITS] <= {WORD_BITS{1'b0}};
            end
            if (z_hit) begin
              z_part_reg[WORD_LSB+:WORD_BITS] <= z_data;
            end else if (first_fire) begin
              z_part_reg[WORD_LSB+:WORD_BITS] <= {WORD_BITS{1'b0}};
            end
          end
        end
      end
    end
  endgenerate

  // Report events
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_round_reg   <= 1'b0;
      ev_overrun_reg <= 1'b0;
      ev_framing_reg <= 1'b0;
      ev_no_code_reg <= 1'b0;
    end else begin
      ev_round_reg   <= first_fire;
      ev_overrun_reg <= blocked_by_full & ~overrun_seen_reg;
      ev_framing_reg <= last_fire & (frame_kind == BOL_ROUND_FRAMING);
      ev_no_code_reg <= last_fire & (frame_kind == BOL_ROUND_NO_CODE);
    end
  end

  // Outputs
  assign s_axis_syn_tready = tready;
  assign empty = ~|busy_reg;
  assign round_valid = full_reg[head_select_reg];
  assign round_kind = kind_reg[head_select_reg*KIND_W+:KIND_W];
  assign round_number = number_reg[head_select_reg*BOL_ROUND_W+:BOL_ROUND_W];
  assign round_params = params_reg[head_select_reg*BOL_PARAMS_W+:BOL_PARAMS_W];
  assign round_elapsed = elapsed_reg[head_select_reg*BOL_CYCLES_W+:BOL_CYCLES_W];
  assign head_x_part = head_select_reg ? x_part_reg[DATA_W+:DATA_W] : x_part_reg[0+:DATA_W];
  assign head_z_part = head_select_reg ? z_part_reg[DATA_W+:DATA_W] : z_part_reg[0+:DATA_W];
  assign round_syn_x = head_x_part[MAX_GENS-1:0];
  assign round_syn_z = head_z_part[MAX_GENS-1:0];

  generate
    if (HAS_READOUT != 0) begin : g_data
      assign round_data_x = head_x_part[MAX_QUBITS-1:0];
      assign round_data_z = head_z_part[MAX_QUBITS-1:0];
    end else begin : g_no_data
      assign round_data_x = {MAX_QUBITS{1'b0}};
      assign round_data_z = {MAX_QUBITS{1'b0}};
    end
  endgenerate

  assign ev_round = ev_round_reg;
  assign ev_overrun = ev_overrun_reg;
  assign ev_framing = ev_framing_reg;
  assign ev_no_code = ev_no_code_reg;

  assign round_buffer = head_select_reg;

  generate
    if (HAS_SOFT != 0) begin : g_soft
      localparam integer CLASS_INDEX_W = $clog2(BOL_CLASSES_PER_BEAT);
      localparam integer SOFT_BEATS_W = BOL_NG_W - CLASS_INDEX_W + 1;
      localparam integer POSITION_W = BEAT_W + 1;

      // Soft section geometry, one cycle behind the inputs
      reg [POSITION_W-1:0] x_start_reg;
      reg [POSITION_W-1:0] z_start_reg;
      reg [POSITION_W-1:0] end_reg;
      reg [BEAT_W-1:0] last_beat_reg;
      wire [SOFT_BEATS_W-1:0] x_soft_beats;
      wire [SOFT_BEATS_W-1:0] z_soft_beats;
      wire [POSITION_W-1:0] x_start_now;
      wire [POSITION_W-1:0] z_start_now;
      wire [POSITION_W-1:0] end_now;

      // Frame and beat
      reg frame_soft_reg;
      reg valid_x_reg;
      reg valid_z_reg;
      reg buffer_reg;
      reg [BOL_SOFT_INDEX_W-1:0] index_reg;
      reg [BOL_AXIS_W-1:0] data_reg;
      wire [POSITION_W-1:0] position;
      wire [BOL_SOFT_INDEX_W-1:0] x_offset;
      wire [BOL_SOFT_INDEX_W-1:0] z_offset;
      wire x_hit;
      wire z_hit;

      // Count soft beats per lane
      assign x_soft_beats = {1'b0, x_checks[BOL_NG_W-1:CLASS_INDEX_W]} +
          {{(SOFT_BEATS_W - 1) {1'b0}}, |x_checks[CLASS_INDEX_W-1:0]};
      assign z_soft_beats = {1'b0, z_checks[BOL_NG_W-1:CLASS_INDEX_W]} +
          {{(SOFT_BEATS_W - 1) {1'b0}}, |z_checks[CLASS_INDEX_W-1:0]};

      // Place the lanes' sections after the syndrome
      assign x_start_now = {2'b00, x_beats_now} + {2'b00, z_beats_now};
      assign z_start_now = x_start_now + {{(POSITION_W - SOFT_BEATS_W) {1'b0}}, x_soft_beats};
      assign end_now = z_start_now + {{(POSITION_W - SOFT_BEATS_W) {1'b0}}, z_soft_beats};

      always @(posedge clk) begin
        x_start_reg <= x_start_now;
        z_start_reg <= z_start_now;
        end_reg <= end_now;
        last_beat_reg <= end_now[BEAT_W-1:0] - BEAT_ONE;
      end

      // Find soft beats inside a soft frame
      // A first beat is never a soft beat, so these run on registers alone
      // and stay off the paths from the stream inputs.
      assign position = {1'b0, beat_count_reg};
      assign x_offset = beat_count_reg[BOL_SOFT_INDEX_W-1:0] - x_start_reg[BOL_SOFT_INDEX_W-1:0];
      assign z_offset = beat_count_reg[BOL_SOFT_INDEX_W-1:0] - z_start_reg[BOL_SOFT_INDEX_W-1:0];
      assign x_hit = in_frame_reg & frame_soft_reg & (position >= x_start_reg) &
          (position < z_start_reg);
      assign z_hit = in_frame_reg & frame_soft_reg & (position >= z_start_reg) &
          (position < end_reg);

      // Latch the round's soft flag, clear for a readout
      always @(posedge clk) begin
        if (!rst_n) begin
          frame_soft_reg <= 1'b0;
        end else if (first_fire) begin
          frame_soft_reg <= params[BOL_PRM_SOFT_BIT] & ~s_axis_syn_tuser[0];
        end
      end

      // Forward each soft beat once, the cycle after it is accepted
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_x_reg <= 1'b0;
          valid_z_reg <= 1'b0;
        end else begin
          valid_x_reg <= beat_fire & x_hit;
          valid_z_reg <= beat_fire & z_hit;
        end
      end

      // Load the beat whenever the frame stands at a soft position. Only an
      // accepted beat raises a valid, and the enable leaves tvalid out.
      always @(posedge clk) begin
        if (x_hit | z_hit) begin
          buffer_reg <= fill_select_reg;
          index_reg  <= z_hit ? z_offset : x_offset;
          data_reg   <= s_axis_syn_tdata;
        end
      end

      assign frame_soft_select = in_frame_reg ? frame_soft_reg : params[BOL_PRM_SOFT_BIT];
      assign soft_last_beat = last_beat_reg;
      assign params_latched = {
        params[BOL_PARAMS_W-1:BOL_PRM_SOFT_BIT+1],
        params[BOL_PRM_SOFT_BIT] & ~s_axis_syn_tuser[0],
        params[BOL_PRM_SOFT_BIT-1:0]
      };
      assign soft_valid_x = valid_x_reg;
      assign soft_valid_z = valid_z_reg;
      assign soft_buffer = buffer_reg;
      assign soft_index = index_reg;
      assign soft_data = data_reg;
    end else begin : g_no_soft
      assign frame_soft_select = 1'b0;
      assign soft_last_beat = {BEAT_W{1'b0}};
      assign params_latched = params;
      assign soft_valid_x = 1'b0;
      assign soft_valid_z = 1'b0;
      assign soft_buffer = 1'b0;
      assign soft_index = {BOL_SOFT_INDEX_W{1'b0}};
      assign soft_data = {BOL_AXIS_W{1'b0}};
    end
  endgenerate

endmodule
