// Soft class ordering proof harness

module bol_soft_order_formal #(
    parameter integer MAX_QUBITS = 64,
    parameter integer MAX_GENS = 32,
    parameter integer HAS_READOUT = 0
) (
    input logic clk,
    input logic [63:0] s_axis_syn_tdata,
    input logic s_axis_syn_tlast,
    input logic s_axis_syn_tuser,
    input logic s_axis_syn_tvalid,
    input logic soft_choice,
    input logic round_take,
    input logic [10:0] x_checks_choice,
    input logic [10:0] z_checks_choice,
    input logic [11:0] num_qubits_choice
);

  `include "bol_defs.vh"

  localparam integer Lanes = 2;
  localparam integer PerBeat = BOL_CLASSES_PER_BEAT;
  localparam integer ClassW = BOL_CLASS_W;
  localparam integer SlotW = MAX_GENS * ClassW;
  localparam integer PosW = 7;
  localparam integer FrameW = 3;
  // Cycles from a take to the first one with the copy in the decode slot:
  // link, border, the store's wait and copy registers
  localparam integer CopyDone = 5;
  localparam integer CopyRead = CopyDone - 1;
  localparam integer BeatStages = 4;
  localparam integer Track = CopyDone + 2;
  localparam [PosW-1:0] PosLimit = {PosW{1'b1}};

  // Reset for the first three cycles
  // The link and the border each add a register to the lane's reset, so
  // three cycles reset the whole chain.
  logic [1:0] reset_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  assign rst_n = reset_count == 2'd3;

  // Hold the geometry from the first cycle
  // The geometry changes only in load mode, with no frame in progress, so
  // one code for the whole trace covers the stream.
  logic first_cycle = 1'b1;
  logic [BOL_NG_W-1:0] x_checks_reg;
  logic [BOL_NG_W-1:0] z_checks_reg;
  logic [BOL_NQ_W-1:0] num_qubits_reg;
  logic [BOL_NG_W-1:0] x_checks;
  logic [BOL_NG_W-1:0] z_checks;
  logic [BOL_NQ_W-1:0] num_qubits;

  assign x_checks   = first_cycle ? x_checks_choice : x_checks_reg;
  assign z_checks   = first_cycle ? z_checks_choice : z_checks_reg;
  assign num_qubits = first_cycle ? num_qubits_choice : num_qubits_reg;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    x_checks_reg <= x_checks;
    z_checks_reg <= z_checks;
    num_qubits_reg <= num_qubits;
  end

  // Ingest, with SOFT and the buffer number as the only live parameters
  logic s_axis_syn_tready;
  logic [BOL_PARAMS_W-1:0] params;
  logic round_valid;
  logic [1:0] round_kind;
  logic [BOL_PARAMS_W-1:0] round_params;
  logic round_buffer;
  logic [Lanes-1:0] soft_valid;
  logic soft_buffer;
  logic [BOL_SOFT_INDEX_W-1:0] soft_index;
  logic [BOL_AXIS_W-1:0] soft_data;

  always_comb begin
    params = '0;
    params[BOL_PRM_SOFT_BIT] = soft_choice;
  end

  bol_syn_ingest #(
      .MAX_QUBITS (MAX_QUBITS),
      .MAX_GENS   (MAX_GENS),
      .HAS_READOUT(HAS_READOUT),
      .HAS_SOFT   (1)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_syn_tdata (s_axis_syn_tdata),
      .s_axis_syn_tlast (s_axis_syn_tlast),
      .s_axis_syn_tuser (s_axis_syn_tuser),
      .s_axis_syn_tvalid(s_axis_syn_tvalid),
      .s_axis_syn_tready(s_axis_syn_tready),
      .params           (params),
      .code_valid       (1'b1),
      .ingest_hold      (1'b0),
      .num_qubits       (num_qubits),
      .x_checks         (x_checks),
      .z_checks         (z_checks),
      .empty            (),
      .round_valid      (round_valid),
      .round_take       (round_take),
      .round_kind       (round_kind),
      .round_number     (),
      .round_params     (round_params),
      .round_elapsed    (),
      .round_buffer     (round_buffer),
      .round_syn_x      (),
      .round_syn_z      (),
      .round_data_x     (),
      .round_data_z     (),
      .ev_round         (),
      .ev_overrun       (),
      .ev_framing       (),
      .ev_no_code       (),
      .soft_valid_x     (soft_valid[0]),
      .soft_valid_z     (soft_valid[1]),
      .soft_buffer      (soft_buffer),
      .soft_index       (soft_index),
      .soft_data        (soft_data)
  );

  // Take a valid round at any time after reset
  always_comb begin
    assume (!round_take || (rst_n && round_valid));
  end

  // Form the lanes' round start as the top level does
  // Without a readout decoder every take starts the lanes, with the head
  // buffer's number.
  logic soft_start;

  assign soft_start = round_take && round_kind == BOL_ROUND_DECODE &&
      round_params[BOL_PRM_SOFT_BIT];

  // Link, border and lane stand-in of each lane
  logic [Lanes-1:0] link_soft_valid;
  logic [Lanes-1:0] border_soft_valid;
  logic [Lanes-1:0] store_beat_valid;
  logic [Lanes-1:0] copy_valid;
  logic [Lanes-1:0] copy_busy;
  logic [Lanes-1:0][SlotW-1:0] classes;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic lane_rst_n;
    logic lane_round_start;
    logic [1:0] lane_round_kind;
    logic [BOL_PARAMS_W-1:0] lane_round_params;
    logic lane_round_buffer;
    logic lane_soft_valid;
    logic lane_soft_buffer;
    logic [BOL_SOFT_INDEX_W-1:0] lane_soft_index;
    logic [BOL_AXIS_W-1:0] lane_soft_data;

    bol_lane_link #(
        .MAX_QUBITS (MAX_QUBITS),
        .MAX_GENS   (MAX_GENS),
        .HAS_BP     (1),
        .HAS_READOUT(HAS_READOUT),
        .HAS_WINDOW (0),
        .HAS_SOFT   (1)
    ) u_link (
        .clk              (clk),
        .rst_n            (rst_n),
        .rst_n_in         (rst_n),
        .round_start      (round_take),
        .round_kind       (round_kind),
        .round_params     (round_params),
        .round_buffer     (round_buffer),
        .soft_valid       (soft_valid[lane]),
        .soft_buffer      (soft_buffer),
        .soft_index       (soft_index),
        .soft_data        (soft_data),
        .lane_rst_n       (lane_rst_n),
        .lane_round_start (lane_round_start),
        .lane_round_kind  (lane_round_kind),
        .lane_round_params(lane_round_params),
        .lane_round_buffer(lane_round_buffer),
        .lane_soft_valid  (lane_soft_valid),
        .lane_soft_buffer (lane_soft_buffer),
        .lane_soft_index  (lane_soft_index),
        .lane_soft_data   (lane_soft_data)
    );

    bol_lane_border #(
        .MAX_QUBITS (MAX_QUBITS),
        .MAX_GENS   (MAX_GENS),
        .NUM_ENGINES(1),
        .HAS_BP     (1),
        .HAS_READOUT(HAS_READOUT),
        .HAS_WINDOW (0),
        .HAS_SOFT   (1)
    ) u_border (
        .clk         (clk),
        .rst_n       (lane_rst_n),
        .round_start (lane_round_start),
        .round_kind  (lane_round_kind),
        .round_params(lane_round_params),
        .round_buffer(lane_round_buffer),
        .soft_valid  (lane_soft_valid),
        .soft_buffer (lane_soft_buffer),
        .soft_index  (lane_soft_index),
        .soft_data   (lane_soft_data)
    );

    assign link_soft_valid[lane] = lane_soft_valid;
    assign border_soft_valid[lane] = u_border.lane_soft_valid;
    assign store_beat_valid[lane] = u_border.u_lane.u_class_store.beat_valid_reg;
    assign copy_valid[lane] = u_border.u_lane.u_class_store.copy_valid_reg;
    assign copy_busy[lane] = u_border.u_lane.copy_busy;
    assign classes[lane] = u_border.u_lane.classes;
  end

  // Frame layout
  logic [PosW-1:0] hard_beats;
  logic [Lanes-1:0][PosW-1:0] soft_beats;
  logic [Lanes-1:0][PosW-1:0] section_start;
  logic [PosW-1:0] frame_beats;
  logic [Lanes-1:0][BOL_NG_W-1:0] lane_checks;

  assign lane_checks[0] = x_checks;
  assign lane_checks[1] = z_checks;
  assign hard_beats = PosW'((x_checks + 63) / 64) + PosW'((z_checks + 63) / 64);
  assign soft_beats[0] = PosW'((x_checks + 15) / 16);
  assign soft_beats[1] = PosW'((z_checks + 15) / 16);
  assign section_start[0] = hard_beats;
  assign section_start[1] = hard_beats + soft_beats[0];
  assign frame_beats = hard_beats + soft_beats[0] + soft_beats[1];

  // Keep the geometry inside the build, with at least one check
  // A code without checks makes the frame's expected last beat wrap to the
  // beat counter's limit.
  always_comb begin
    assume (x_checks <= BOL_NG_W'(MAX_GENS) && z_checks <= BOL_NG_W'(MAX_GENS));
    assume (x_checks != '0 || z_checks != '0);
    assume (num_qubits <= BOL_NQ_W'(MAX_QUBITS));
  end

  // Follow the stream
  // Frames fill the buffers in turn from buffer 0, and each frame is
  // numbered as it starts.
  logic accept;
  logic in_frame_reg;
  logic [PosW-1:0] position_reg;
  logic [FrameW-1:0] frame_reg;
  logic frame_soft_reg;
  logic [PosW-1:0] position;
  logic frame_soft;
  logic frame_buffer;

  assign accept = s_axis_syn_tvalid && s_axis_syn_tready;
  assign position = in_frame_reg ? position_reg : '0;
  assign frame_soft = in_frame_reg ? frame_soft_reg : soft_choice && !s_axis_syn_tuser;
  assign frame_buffer = frame_reg[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      position_reg <= '0;
      frame_reg <= '0;
      frame_soft_reg <= 1'b0;
    end else if (accept) begin
      in_frame_reg <= !s_axis_syn_tlast;
      position_reg <= position == PosLimit ? PosLimit : position + 1'b1;
      frame_soft_reg <= frame_soft;
      if (s_axis_syn_tlast) begin
        frame_reg <= frame_reg + 1'b1;
      end
    end
  end

  // Record each buffer's last frame and its classes
  logic [1:0][FrameW-1:0] buffer_frame;
  logic [1:0] buffer_soft_whole;
  logic [Lanes-1:0][1:0][SlotW-1:0] shadow;
  logic [Lanes-1:0][PosW-1:0] beat_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_soft_whole[0] <= 1'b0;
      buffer_soft_whole[1] <= 1'b0;
    end else if (accept && s_axis_syn_tlast) begin
      buffer_frame[frame_buffer] <= frame_reg;
      buffer_soft_whole[frame_buffer] <= frame_soft && position == frame_beats - 1'b1;
    end
  end

  assign beat_offset[0] = position - section_start[0];
  assign beat_offset[1] = position - section_start[1];

  // Write the whole shadow from one process. With a process per check the
  // synthesis flow folded the decode slot check to a constant.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int check = 0; check < MAX_GENS; check++) begin
        if (rst_n && accept && frame_soft && position >= section_start[lane] &&
            beat_offset[lane] < soft_beats[lane] && beat_offset[lane] == PosW'(check / PerBeat)) begin
          shadow[lane][frame_buffer][check*ClassW+:ClassW] <=
              s_axis_syn_tdata[(check%PerBeat)*ClassW+:ClassW];
        end
      end
    end
  end

  // Tag each soft beat with its frame through the ingest, link, border and
  // the store's beat register
  logic [BeatStages:1][FrameW-1:0] beat_frame;

  always_ff @(posedge clk) begin
    beat_frame[1] <= frame_reg;
    for (int stage = 2; stage <= BeatStages; stage++) begin
      beat_frame[stage] <= beat_frame[stage-1];
    end
  end

  logic [BeatStages:1][Lanes-1:0] stage_valid;

  assign stage_valid[1] = soft_valid;
  assign stage_valid[2] = link_soft_valid;
  assign stage_valid[3] = border_soft_valid;
  assign stage_valid[4] = store_beat_valid;

  // Follow the takes
  logic [FrameW-1:0] head_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= '0;
    end else if (round_take) begin
      head_reg <= head_reg + 1'b1;
    end
  end

  // Expected decode slot of each soft start, from its take to its copy
  logic [Track:1] expect_valid;
  logic [Track:1] expect_buffer;
  logic [Track:1][FrameW-1:0] expect_frame;
  logic [CopyDone:1][Lanes-1:0][SlotW-1:0] expect_classes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid[1] <= soft_start;
      for (int stage = 2; stage <= Track; stage++) begin
        expect_valid[stage] <= expect_valid[stage-1];
      end
    end
    expect_buffer[1] <= head_reg[0];
    expect_frame[1]  <= head_reg;
    for (int lane = 0; lane < Lanes; lane++) begin
      expect_classes[1][lane] <= shadow[lane][head_reg[0]];
    end
    for (int stage = 2; stage <= Track; stage++) begin
      expect_buffer[stage] <= expect_buffer[stage-1];
      expect_frame[stage]  <= expect_frame[stage-1];
    end
    for (int stage = 2; stage <= CopyDone; stage++) begin
      expect_classes[stage] <= expect_classes[stage-1];
    end
  end

  // Checks of a lane's code, the rest are pad
  logic [Lanes-1:0][SlotW-1:0] check_mask;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_mask
    for (genvar check = 0; check < MAX_GENS; check++) begin : g_check
      assign check_mask[lane][check*ClassW+:ClassW] =
          {ClassW{BOL_NG_W'(check) < lane_checks[lane]}};
    end
  end

  // Soft starts and copies in the last cycles
  logic [CopyDone:1] take_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_history <= '0;
    end else begin
      take_history <= {take_history[CopyDone-1:1], soft_start};
    end
  end

  always_comb begin
    if (rst_n) begin
      // Take the rounds in frame order
      if (round_take) begin
        take_in_order : assert (round_buffer == head_reg[0] &&
                                buffer_frame[head_reg[0]] == head_reg);
        soft_start_whole : assert (soft_start == buffer_soft_whole[head_reg[0]]);
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    logic left_behind;

    always_comb begin
      left_behind = 1'b0;
      for (int stage = 1; stage <= BeatStages; stage++) begin
        if (stage_valid[stage][lane] && beat_frame[stage] == expect_frame[CopyRead]) begin
          left_behind = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // Copy every class of the started frame
        if (expect_valid[CopyDone]) begin
          decode_slot_equals_frame :
          assert (((classes[lane] ^ expect_classes[CopyDone][lane]) & check_mask[lane]) == '0);
        end

        // Leave no beat of the started frame behind the copy
        if (expect_valid[CopyRead]) begin
          no_write_left_behind : assert (!left_behind);
        end

        // Hold the store busy from the start until the copy is complete
        copy_busy_window : assert (copy_busy[lane] == (take_history[3] || take_history[4]));
        copy_in_time : assert (copy_valid[lane] == take_history[CopyRead]);
      end
    end
  end

  // Points that the bound must reach
  logic last_reg;
  logic [FrameW-1:0] last_frame_reg;

  always_ff @(posedge clk) begin
    last_reg <= rst_n && accept && s_axis_syn_tlast;
    last_frame_reg <= frame_reg;
  end

  // Same-buffer write of the next frame within three cycles of the copy
  logic [Lanes-1:0] next_write_near_copy;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_near
    always_comb begin
      next_write_near_copy[lane] = 1'b0;
      for (int stage = CopyRead; stage <= Track; stage++) begin
        if (expect_valid[stage] && store_beat_valid[lane] &&
            beat_frame[BeatStages] == expect_frame[stage] + 3'd2) begin
          next_write_near_copy[lane] = 1'b1;
        end
      end
    end
  end

  logic next_frame_at_take;

  assign next_frame_at_take = rst_n && accept && !in_frame_reg && expect_valid[1] &&
      frame_reg == expect_frame[1] + 3'd2;

  always_comb begin
    if (rst_n) begin
      take_after_last_beat :
      cover (soft_start && last_reg && last_frame_reg == head_reg && z_checks != 0);
      take_after_last_x_beat :
      cover (soft_start && last_reg && last_frame_reg == head_reg && z_checks == 0 &&
             x_checks != 0);
      second_beat_started : cover (soft_start && x_checks > 16 && z_checks > 16);
      next_frame_after_take : cover (next_frame_at_take);
      next_x_write_near_copy : cover (next_write_near_copy[0]);
      next_z_write_near_copy : cover (next_write_near_copy[1]);
    end
  end

endmodule
