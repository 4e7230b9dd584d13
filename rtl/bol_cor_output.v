// Correction output

module bol_cor_output (
    clk,
    rst_n,
    x_push,
    x_beat,
    x_kind,
    x_room,
    z_push,
    z_beat,
    z_kind,
    z_room,
    m_axis_cor_tdata,
    m_axis_cor_tlast,
    m_axis_cor_tuser,
    m_axis_cor_tvalid,
    m_axis_cor_tready
);

  // Readout beats are not built yet. They pass like correction beats, and
  // the parameter only keeps the build's parameter set in one place.
  /* verilator lint_off UNUSEDPARAM */
  parameter integer HAS_READOUT = 0;
  /* verilator lint_on UNUSEDPARAM */

  // The shared header holds the constants of every unit, so most of them
  // are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KIND_W = 2;
  localparam integer ENTRY_W = KIND_W + BOL_AXIS_W;

  input wire clk;
  input wire rst_n;
  input wire x_push;
  input wire [BOL_AXIS_W-1:0] x_beat;
  input wire [2-1:0] x_kind;
  output wire [BOL_COR_ROOM_W-1:0] x_room;
  input wire z_push;
  input wire [BOL_AXIS_W-1:0] z_beat;
  input wire [2-1:0] z_kind;
  output wire [BOL_COR_ROOM_W-1:0] z_room;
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
  reg out_valid_reg;
  reg out_last_reg;
  reg [BOL_COR_USER_W-1:0] out_user_reg;
  reg [BOL_AXIS_W-1:0] out_data_reg;

  reg take_x;
  reg take_z;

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
  wire [KIND_W-1:0] x_head_kind = x_head[BOL_AXIS_W+:KIND_W];
  wire [KIND_W-1:0] z_head_kind = z_head[BOL_AXIS_W+:KIND_W];
  wire x_has_status = ~x_empty & (x_head_kind == BOL_BEAT_STATUS);
  wire z_has_status = ~z_empty & (z_head_kind == BOL_BEAT_STATUS);
  wire x_has_correction = ~x_empty & (x_head_kind != BOL_BEAT_STATUS);
  wire z_has_correction = ~z_empty & (z_head_kind != BOL_BEAT_STATUS);

  wire advance = ~out_valid_reg | m_axis_cor_tready;

  // Pick next beat
  // A lane whose head is a status beat waits for the other lane's status.
  // Once the X status has left, only the Z status may follow, so the next
  // round of the X lane cannot slip in before the round closes.
  always @* begin
    take_x = 1'b0;
    take_z = 1'b0;
    if (z_status_due_reg) begin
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

  // Load output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_user_reg  <= {BOL_COR_USER_W{1'b0}};
    end else if (advance) begin
      out_valid_reg <= take_x | take_z;
      out_last_reg  <= take_z & z_status_due_reg;
      out_user_reg  <= take_z ? {1'b1, z_head_kind} : {1'b0, x_head_kind};
    end
  end

  always @(posedge clk) begin
    if (advance & (take_x | take_z)) begin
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
