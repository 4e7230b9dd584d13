// Readout toggle queue proof harness

module bol_readout_lane_formal #(
    parameter integer MAX_QUBITS = 16,
    parameter integer MAX_GENS = 8,
    parameter integer MAX_LOGICALS = 64,
    parameter integer LANE_PUSHES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic tog_enable,
    input logic tog_valid,
    input logic [8*11-1:0] tog_qubits,
    input logic [7:0] tog_qubit_mask
);

  `include "bol_defs.vh"

  localparam integer UNCHECKED_PUSHES = LANE_PUSHES + BOL_BORDER_IN + BOL_BORDER_OUT;

  logic room;
  logic busy;

  bol_readout_lane #(
      .MAX_QUBITS  (MAX_QUBITS),
      .MAX_GENS    (MAX_GENS),
      .MAX_LOGICALS(MAX_LOGICALS)
  ) u_readout_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (1'b0),
      .data          ('0),
      .fold          (1'b0),
      .frame         ('0),
      .frame_syndrome('0),
      .walk_en       (1'b0),
      .walk_row      ('0),
      .walk_rd_data  ('0),
      .residual      (),
      .tog_enable    (tog_enable),
      .tog_valid     (tog_valid),
      .tog_qubits    (tog_qubits),
      .tog_qubit_mask(tog_qubit_mask),
      .room          (room),
      .parity        (),
      .busy          (busy),
      .wr_valid      (1'b0),
      .wr_index      ('0),
      .wr_data       ('0),
      .tbl_clear     (1'b0),
      .clear_busy    ()
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Toggles pushed since room was last shown
  // The lane tests room before a commit and before a seeded qubit that
  // opens a correction beat. A beat takes up to four seeded qubits and two
  // toggles can be in flight behind the test, which makes LANE_PUSHES.
  // Room reaches the lane BOL_BORDER_IN cycles late and each toggle comes
  // back BOL_BORDER_OUT cycles late, at most one per cycle, so at most
  // UNCHECKED_PUSHES toggles reach the queue after the last cycle in which
  // room was shown.
  wire push = tog_enable && tog_valid && tog_qubit_mask != '0;
  logic [3:0] unchecked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unchecked <= '0;
    end else if (room) begin
      unchecked <= '0;
    end else if (push) begin
      unchecked <= unchecked + 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    pushes_after_room : assume (!push || room || unchecked < 4'(UNCHECKED_PUSHES));
  end

  // The toggle queue never overflows
  always_ff @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      queue_no_overflow : assert (!(u_readout_lane.queue_push && u_readout_lane.queue_full));
    end
  end

endmodule
