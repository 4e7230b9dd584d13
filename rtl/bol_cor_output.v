// Correction output

module bol_cor_output (
    clk,
    rst_n,
    x_push,
    x_beat,
    x_kind,
    x_room,
    x_release,
    z_push,
    z_beat,
    z_kind,
    z_room,
    z_release,
    ro_beats,
    ro_valid,
    ro_data,
    ro_lane,
    ro_ready,
    m_axis_cor_tdata,
    m_axis_cor_tlast,
    m_axis_cor_tuser,
    m_axis_cor_tvalid,
    m_axis_cor_tready
);

  parameter integer HAS_READOUT = 0;

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KIND_W = 2;
  localparam integer ENTRY_W = KIND_W + BOL_AXIS_W;
  localparam integer RO_BEATS_W = 3;
  localparam integer PARITY_LEFT_W = RO_BEATS_W + 1;
  localparam [PARITY_LEFT_W-1:0] PARITY_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire x_push;
  input wire [BOL_AXIS_W-1:0] x_beat;
  input wire [2-1:0] x_kind;
  output wire [BOL_COR_ROOM_W-1:0] x_room;
  output wire x_release;
  input wire z_push;
  input wire [BOL_AXIS_W-1:0] z_beat;
  input wire [2-1:0] z_kind;
  output wire [BOL_COR_ROOM_W-1:0] z_room;
  output wire z_release;
  input wire [RO_BEATS_W-1:0] ro_beats;
  input wire ro_valid;
  input wire [BOL_AXIS_W-1:0] ro_data;
  input wire ro_lane;
  output wire ro_ready;
  output wire [BOL_AXIS_W-1:0] m_axis_cor_tdata;
  output wire m_axis_cor_tlast;
  output wire [BOL_COR_USER_W-1:0] m_axis_cor_tuser;
  output wire m_axis_cor_tvalid;
  input wire m_axis_cor_tready;

  // The lanes check room before every push, so the full flags are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire x_full;
  wire z_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire x_empty;
  wire z_empty;
  wire [ENTRY_W-1:0] x_head;
  wire [ENTRY_W-1:0] z_head;
  wire x_pop;
  wire z_pop;

  reg turn_z_reg;
  reg z_status_due_reg;
  reg [PARITY_LEFT_W-1:0] parity_left_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg [BOL_COR_USER_W-1:0] out_user_reg;
  reg [BOL_AXIS_W-1:0] out_data_reg;

  reg take_x;
  reg take_z;
  reg take_parity;

  // Lane FIFOs
  bol_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BOL_COR_FIFO_DEPTH)
  ) u_x_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(x_push),
      .push_data({x_kind, x_beat}),
      .full(x_full),
      .free(x_room),
      .pop(x_pop),
      .pop_data(x_head),
      .empty(x_empty)
  );

  bol_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BOL_COR_FIFO_DEPTH)
  ) u_z_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(z_push),
      .push_data({z_kind, z_beat}),
      .full(z_full),
      .free(z_room),
      .pop(z_pop),
      .pop_data(z_head),
      .empty(z_empty)
  );

  // Classify heads
  // A readout round's status beats leave as ordinary status beats.
  wire [KIND_W-1:0] x_head_kind = x_head[BOL_AXIS_W+:KIND_W];
  wire [KIND_W-1:0] z_head_kind = z_head[BOL_AXIS_W+:KIND_W];
  wire x_head_status = (x_head_kind == BOL_BEAT_STATUS) | (x_head_kind == BOL_BEAT_STATUS_READOUT);
  wire z_head_status = (z_head_kind == BOL_BEAT_STATUS) | (z_head_kind == BOL_BEAT_STATUS_READOUT);
  wire x_has_status = ~x_empty & x_head_status;
  wire z_has_status = ~z_empty & z_head_status;
  wire x_has_correction = ~x_empty & ~x_head_status;
  wire z_has_correction = ~z_empty & ~z_head_status;
  wire [KIND_W-1:0] x_out_kind = x_head_status ? BOL_BEAT_STATUS : x_head_kind;
  wire [KIND_W-1:0] z_out_kind = z_head_status ? BOL_BEAT_STATUS : z_head_kind;
  wire parity_follows = (HAS_READOUT != 0) & (z_head_kind == BOL_BEAT_STATUS_READOUT) &
      (ro_beats != {RO_BEATS_W{1'b0}});
  wire parity_phase = parity_left_reg != {PARITY_LEFT_W{1'b0}};

  wire advance = ~out_valid_reg | m_axis_cor_tready;

  // Pick next beat
  // A lane whose head is a status beat waits for the other lane's status.
  // Once the X status has left, only the Z status may follow, so the next
  // round of the X lane cannot slip in before the round closes. The parity
  // beats of a readout then follow the Z status before anything else.
  always @* begin
    take_x = 1'b0;
    take_z = 1'b0;
    take_parity = 1'b0;
    if (parity_phase) begin
      take_parity = ro_valid;
    end else if (z_status_due_reg) begin
      take_z = z_has_status;
    end else if (x_has_correction & z_has_correction) begin
      take_x = ~turn_z_reg;
      take_z = turn_z_reg;
    end else if (x_has_correction) begin
      take_x = 1'b1;
    end else if (z_has_correction) begin
      take_z = 1'b1;
    end else if (x_has_status & z_has_status) begin
      take_x = 1'b1;
    end
  end

  assign x_pop = advance & take_x;
  assign z_pop = advance & take_z;

  // Return a credit to the lane for every beat that leaves its FIFO
  assign x_release = x_pop;
  assign z_release = z_pop;
  // Gate with the reset input, like tvalid below
  assign ro_ready = advance & parity_phase & rst_n;

  // Track turn and round close
  always @(posedge clk) begin
    if (!rst_n) begin
      turn_z_reg <= 1'b0;
      z_status_due_reg <= 1'b0;
    end else begin
      if (x_pop & x_has_correction) begin
        turn_z_reg <= 1'b1;
      end else if (z_pop & z_has_correction) begin
        turn_z_reg <= 1'b0;
      end

      if (x_pop & x_has_status) begin
        z_status_due_reg <= 1'b1;
      end else if (z_pop & z_has_status) begin
        z_status_due_reg <= 1'b0;
      end
    end
  end

  // Count parity beats of a readout
  always @(posedge clk) begin
    if (!rst_n) begin
      parity_left_reg <= {PARITY_LEFT_W{1'b0}};
    end else if (z_pop & z_has_status & parity_follows) begin
      parity_left_reg <= {ro_beats, 1'b0};
    end else if (advance & take_parity) begin
      parity_left_reg <= parity_left_reg - PARITY_ONE;
    end
  end

  // Load output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_user_reg  <= {BOL_COR_USER_W{1'b0}};
    end else if (advance) begin
      out_valid_reg <= take_x | take_z | take_parity;
      out_last_reg <= (take_z & z_status_due_reg & ~parity_follows) |
          (take_parity & (parity_left_reg == PARITY_ONE));
      if (take_parity) begin
        out_user_reg <= {ro_lane, BOL_BEAT_READOUT};
      end else if (take_z) begin
        out_user_reg <= {1'b1, z_out_kind};
      end else begin
        out_user_reg <= {1'b0, x_out_kind};
      end
    end
  end

  always @(posedge clk) begin
    if (advance & take_parity) begin
      out_data_reg <= ro_data;
    end else if (advance & (take_x | take_z)) begin
      out_data_reg <= take_z ? z_head[BOL_AXIS_W-1:0] : x_head[BOL_AXIS_W-1:0];
    end
  end

  // Valid is gated by reset so that it falls in the first cycle of a reset,
  // not one cycle later as the synchronous reset alone would give.
  assign m_axis_cor_tvalid = out_valid_reg & rst_n;
  assign m_axis_cor_tlast  = out_last_reg;
  assign m_axis_cor_tuser  = out_user_reg;
  assign m_axis_cor_tdata  = out_data_reg;

endmodule
