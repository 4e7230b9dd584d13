// Correction output proof harness

module bol_cor_output_formal (
    input logic clk,
    input logic rst_n,
    input logic x_push,
    input logic [1:0] x_kind,
    input logic z_push,
    input logic [1:0] z_kind,
    input logic m_axis_cor_tready
);

  `include "bol_defs.vh"

  // Tag every pushed beat with its lane's round
  // The beat carries the count of its lane's status beats pushed before it,
  // modulo four, so the output shows which round each beat belongs to. The
  // other data bits play no part in the order and are left zero.
  localparam integer TagW = 2;
  logic [TagW-1:0] x_round_in;
  logic [TagW-1:0] z_round_in;
  logic [TagW-1:0] x_round_out;
  logic [TagW-1:0] z_round_out;

  wire [63:0] x_beat = 64'(x_round_in);
  wire [63:0] z_beat = 64'(z_round_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_round_in <= '0;
      z_round_in <= '0;
    end else begin
      if (x_push && x_kind == BOL_BEAT_STATUS) begin
        x_round_in <= x_round_in + 1'b1;
      end
      if (z_push && z_kind == BOL_BEAT_STATUS) begin
        z_round_in <= z_round_in + 1'b1;
      end
    end
  end

  logic [5:0] x_room;
  logic [5:0] z_room;
  logic [63:0] m_axis_cor_tdata;
  logic m_axis_cor_tlast;
  logic [2:0] m_axis_cor_tuser;
  logic m_axis_cor_tvalid;

  bol_cor_output #(
      .HAS_READOUT(0)
  ) u_cor_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .x_push           (x_push),
      .x_beat           (x_beat),
      .x_kind           (x_kind),
      .x_room           (x_room),
      .z_push           (z_push),
      .z_beat           (z_beat),
      .z_kind           (z_kind),
      .z_room           (z_room),
      .ro_beats         ('0),
      .ro_valid         (1'b0),
      .ro_data          ('0),
      .ro_lane          (1'b0),
      .ro_ready         (),
      .m_axis_cor_tdata (m_axis_cor_tdata),
      .m_axis_cor_tlast (m_axis_cor_tlast),
      .m_axis_cor_tuser (m_axis_cor_tuser),
      .m_axis_cor_tvalid(m_axis_cor_tvalid),
      .m_axis_cor_tready(m_axis_cor_tready)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Keep the lanes to their rules
  // A lane pushes only into room and only correction or status beats, as in
  // a build without the readout decoder.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    x_push_room : assume (!x_push || x_room != '0);
    z_push_room : assume (!z_push || z_room != '0);
    x_push_kind : assume (!x_push || x_kind == BOL_BEAT_CORRECTION || x_kind == BOL_BEAT_STATUS);
    z_push_kind : assume (!z_push || z_kind == BOL_BEAT_CORRECTION || z_kind == BOL_BEAT_STATUS);
  end

  // Status beats sent since reset, X ahead of Z by at most one
  wire handshake = m_axis_cor_tvalid && m_axis_cor_tready;
  wire out_z = m_axis_cor_tuser[2];
  wire [1:0] out_kind = m_axis_cor_tuser[1:0];
  logic x_status_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_status_ahead <= 1'b0;
      x_round_out <= '0;
      z_round_out <= '0;
    end else if (handshake && out_kind == BOL_BEAT_STATUS) begin
      x_status_ahead <= !out_z;
      if (out_z) begin
        z_round_out <= z_round_out + 1'b1;
      end else begin
        x_round_out <= x_round_out + 1'b1;
      end
    end
  end

  // Every correction beat leaves outside a round close, the X status comes
  // first, and the Z status closes the round with tlast
  always_ff @(posedge clk) begin
    if (rst_n && handshake) begin
      correction_before_status : assert (out_kind != BOL_BEAT_CORRECTION || !x_status_ahead);
      x_status_first : assert (out_kind != BOL_BEAT_STATUS || out_z || !x_status_ahead);
      z_status_second : assert (out_kind != BOL_BEAT_STATUS || !out_z || x_status_ahead);
      last_on_z_status : assert (m_axis_cor_tlast == (out_kind == BOL_BEAT_STATUS && out_z));
      beat_in_round : assert (m_axis_cor_tdata == 64'(out_z ? z_round_out : x_round_out));
      known_kind : assert (out_kind == BOL_BEAT_CORRECTION || out_kind == BOL_BEAT_STATUS);
    end
  end

  // Round close in the output order
  logic x_status_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_status_sent <= 1'b0;
    end else if (handshake && out_kind == BOL_BEAT_STATUS && !out_z) begin
      x_status_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      round_closed : cover (handshake && m_axis_cor_tlast && x_status_sent);
    end
  end

endmodule
