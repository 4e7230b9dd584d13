// Code tables port checker

module bol_code_tables_chk (
    clk,
    rst_n,
    wr_valid,
    staged_write,
    clear,
    clear_busy,
    g2q_rd_en,
    adj_rd_en,
    adj_rd_index,
    c2g_rd_en,
    q2c_rd_en,
    walk_rd_en
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLEAR_ROWS = (MAX_QUBITS > MAX_GENS) ? MAX_QUBITS : MAX_GENS;
  localparam integer CLEAR_LIMIT = MAX_QUBITS + 16;

  input logic clk;
  input logic rst_n;
  input logic wr_valid;
  input logic [1:0] staged_write;
  input logic clear;
  input logic clear_busy;
  input logic g2q_rd_en;
  input logic [NUM_ENGINES-1:0] adj_rd_en;
  input logic [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  input logic c2g_rd_en;
  input logic q2c_rd_en;
  input logic walk_rd_en;

  function automatic logic [BOL_ADJ_BANK_W-1:0] bank_of(input logic [BOL_GEN_W-1:0] gen);
    return gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
  endfunction

  // Hold the checks off until the first reset, since the state before it
  // is random in simulation.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = rst_n && reset_seen;

  wire any_read = g2q_rd_en || (|adj_rd_en) || c2g_rd_en || q2c_rd_en || walk_rd_en;

  // Count clear cycles
  int  clear_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      clear_cycles <= 0;
    end else if (clear_busy) begin
      clear_cycles <= clear_cycles + 1;
    end
  end

  // Enabled adjacency ports use distinct banks
  for (genvar first = 0; first < NUM_ENGINES; first++) begin : g_first
    for (genvar second = first + 1; second < NUM_ENGINES; second++) begin : g_second
      distinct_banks :
      assert property (@(posedge clk) disable iff (!checking)
          adj_rd_en[first] && adj_rd_en[second] |->
          bank_of(
          adj_rd_index[BOL_GEN_W*first+:BOL_GEN_W]
      ) != bank_of(
          adj_rd_index[BOL_GEN_W*second+:BOL_GEN_W]
      ));
    end
  end

  // No read during clear or write
  no_read_clearing :
  assert property (@(posedge clk) disable iff (!checking) (clear || clear_busy) |-> !any_read);
  no_read_writing :
  assert property (@(posedge clk) disable iff (!checking) wr_valid |-> !any_read);
  no_read_staged :
  assert property (@(posedge clk) disable iff (!checking) (|staged_write) |-> !any_read);

  // A write reaches its RAM group in the next cycle
  write_lands :
  assert property (@(posedge clk) disable iff (!checking) staged_write[0] |=> staged_write[1]);
  no_write_clearing :
  assert property (@(posedge clk) disable iff (!checking) clear_busy |-> !wr_valid);

  // Clear timing
  clear_starts :
  assert property (@(posedge clk) disable iff (!checking) clear |=> clear_busy);
  clear_bounded :
  assert property (@(posedge clk) disable iff (!checking) clear_busy |-> clear_cycles < CLEAR_LIMIT);
  // The last row is written a cycle after the counter stops
  clear_ends :
  assert property (@(posedge clk) disable iff (!checking)
      clear_busy && !clear && (clear_cycles == CLEAR_ROWS) |=> !clear_busy);

endmodule

bind bol_code_tables bol_code_tables_chk #(
    .MAX_QUBITS (MAX_QUBITS),
    .MAX_GENS   (MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES)
) u_code_tables_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .staged_write({
      g2q_write_reg || c2g_write_reg || (|q2c_write_reg) || (|adj_write_reg), in_valid_reg
    }),
    .clear(clear),
    .clear_busy(clear_busy),
    .g2q_rd_en(g2q_rd_en),
    .adj_rd_en(adj_rd_en),
    .adj_rd_index(adj_rd_index),
    .c2g_rd_en(c2g_rd_en),
    .q2c_rd_en(q2c_rd_en),
    .walk_rd_en(walk_rd_en)
);
