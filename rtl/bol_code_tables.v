// Lane code tables

module bol_code_tables (
    clk,
    rst_n,
    wr_valid,
    wr_table,
    wr_index,
    wr_data,
    clear,
    clear_busy,
    g2q_rd_en,
    g2q_rd_index,
    g2q_rd_data,
    adj_rd_en,
    adj_rd_index,
    adj_rd_data,
    c2g_rd_en,
    c2g_rd_index,
    c2g_rd_data,
    q2c_rd_en,
    q2c_rd_index,
    q2c_rd_data,
    walk_rd_en,
    walk_rd_row,
    walk_rd_data
);

  parameter integer MAX_QUBITS = 2048;
  parameter integer MAX_GENS = 1024;
  parameter integer NUM_ENGINES = 4;

  // Most constants of the shared header belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [2-1:0] wr_table;
  // A build below the largest size addresses only the low index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_QUBIT_W-1:0] wr_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BOL_ENTRY_W-1:0] wr_data;
  input wire clear;
  output wire clear_busy;
  input wire g2q_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_GEN_W-1:0] g2q_rd_index;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [BOL_G2Q_W-1:0] g2q_rd_data;
  input wire [NUM_ENGINES-1:0] adj_rd_en;
  input wire [NUM_ENGINES*BOL_GEN_W-1:0] adj_rd_index;
  output wire [NUM_ENGINES*BOL_ADJ_W-1:0] adj_rd_data;
  input wire c2g_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_CHECK_W-1:0] c2g_rd_index;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [BOL_C2G_W-1:0] c2g_rd_data;
  input wire q2c_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_QUBIT_W-1:0] q2c_rd_index;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [BOL_Q2C_W-1:0] q2c_rd_data;
  input wire walk_rd_en;
  // Builds below the largest use only the low row bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BOL_QUBIT_W-BOL_READOUT_BANK_W-1:0] walk_rd_row;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [BOL_READOUT_BANKS*BOL_Q2C_W-1:0] walk_rd_data;

  // Table depths and address widths
  localparam integer GEN_ADDR_W = (MAX_GENS > 1) ? $clog2(MAX_GENS) : 1;
  localparam integer Q2C_DEPTH = (MAX_QUBITS + BOL_READOUT_BANKS - 1) / BOL_READOUT_BANKS;
  localparam integer Q2C_ADDR_W = (Q2C_DEPTH > 1) ? $clog2(Q2C_DEPTH) : 1;
  localparam integer ADJ_DEPTH = (MAX_GENS + BOL_ADJ_BANKS - 1) / BOL_ADJ_BANKS;
  localparam integer ADJ_ADDR_W = (ADJ_DEPTH > 1) ? $clog2(ADJ_DEPTH) : 1;
  localparam integer CLEAR_ROWS = (MAX_QUBITS > MAX_GENS) ? MAX_QUBITS : MAX_GENS;
  localparam integer CLEAR_W = (CLEAR_ROWS > 1) ? $clog2(CLEAR_ROWS) : 1;
  localparam integer BANK_SEL_W = NUM_ENGINES * BOL_ADJ_BANK_W;
  localparam integer CLEAR_LAST_ROW = CLEAR_ROWS - 1;
  localparam [CLEAR_W-1:0] CLEAR_LAST = CLEAR_LAST_ROW[CLEAR_W-1:0];
  localparam [CLEAR_W:0] GEN_ROWS = MAX_GENS[CLEAR_W:0];
  localparam [CLEAR_W:0] Q2C_ROWS = Q2C_DEPTH[CLEAR_W:0];
  localparam [CLEAR_W:0] ADJ_ROWS = ADJ_DEPTH[CLEAR_W:0];

  // Adjacency bank and row of a generator
  function [BOL_ADJ_BANK_W-1:0] adj_bank;
    input [BOL_GEN_W-1:0] gen;
    begin
      adj_bank = gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
    end
  endfunction

  // The row takes only the index bits that the build needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function [ADJ_ADDR_W-1:0] adj_row;
    input [BOL_GEN_W-1:0] gen;
    begin
      adj_row = gen[BOL_ADJ_BANK_W+:ADJ_ADDR_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg clear_busy_reg;
  reg [CLEAR_W-1:0] clear_row_reg;
  reg [BANK_SEL_W-1:0] port_bank_reg;

  // Only the low index bits address the tables, and the check and qubit
  // entries use only the low part of the write bus.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_GEN_W-1:0] wr_gen = wr_index[BOL_GEN_W-1:0];
  wire [BOL_ENTRY_W-1:0] wr_entry = wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  wire wr_gen_hit = wr_valid && (wr_table == BOL_TABLE_GEN);
  wire wr_check_hit = wr_valid && (wr_table == BOL_TABLE_CHECK);
  wire wr_qubit_hit = wr_valid && (wr_table == BOL_TABLE_QUBIT);

  // Run clear row counter
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_reg <= 1'b0;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else if (clear) begin
      clear_busy_reg <= 1'b1;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else if (clear_busy_reg) begin
      if (clear_row_reg == CLEAR_LAST) begin
        clear_busy_reg <= 1'b0;
      end
      clear_row_reg <= clear_row_reg + 1'b1;
    end
  end

  assign clear_busy = clear_busy_reg;

  // Generator-to-qubit table
  wire [BOL_G2Q_W-1:0] g2q_wr_entry;
  genvar slot;
  generate
    for (slot = 0; slot < BOL_MAX_WEIGHT; slot = slot + 1) begin : g_g2q_slot
      assign g2q_wr_entry[BOL_G2Q_QUBIT_LSB+BOL_QUBIT_W*slot+:BOL_QUBIT_W] =
          wr_entry[BOL_GEN_QUBIT_LSB+BOL_QUBIT_W*slot+:BOL_QUBIT_W];
    end
  endgenerate
  assign g2q_wr_entry[BOL_WEIGHT_W-1:0] = wr_entry[BOL_WEIGHT_W-1:0];

  wire g2q_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < GEN_ROWS);
  wire g2q_en = clear_busy_reg ? g2q_clear_en : (wr_gen_hit || g2q_rd_en);
  wire g2q_we = clear_busy_reg || wr_gen_hit;
  wire [GEN_ADDR_W-1:0] g2q_addr = clear_busy_reg ? clear_row_reg[GEN_ADDR_W-1:0] :
      wr_gen_hit ? wr_gen[GEN_ADDR_W-1:0] : g2q_rd_index[GEN_ADDR_W-1:0];
  wire [BOL_G2Q_W-1:0] g2q_wdata = clear_busy_reg ? {BOL_G2Q_W{1'b0}} : g2q_wr_entry;

  bol_ram_sp #(
      .WIDTH(BOL_G2Q_W),
      .DEPTH(MAX_GENS)
  ) u_g2q_ram (
      .clk  (clk),
      .en   (g2q_en),
      .we   (g2q_we),
      .addr (g2q_addr),
      .wdata(g2q_wdata),
      .rdata(g2q_rd_data)
  );

  // Check-to-generator table
  wire c2g_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < GEN_ROWS);
  wire c2g_en = clear_busy_reg ? c2g_clear_en : (wr_check_hit || c2g_rd_en);
  wire c2g_we = clear_busy_reg || wr_check_hit;
  wire [GEN_ADDR_W-1:0] c2g_addr = clear_busy_reg ? clear_row_reg[GEN_ADDR_W-1:0] :
      wr_check_hit ? wr_gen[GEN_ADDR_W-1:0] : c2g_rd_index[GEN_ADDR_W-1:0];
  wire [BOL_C2G_W-1:0] c2g_wdata = clear_busy_reg ? {BOL_C2G_W{1'b0}} : wr_entry[BOL_C2G_W-1:0];

  bol_ram_sp #(
      .WIDTH(BOL_C2G_W),
      .DEPTH(MAX_GENS)
  ) u_c2g_ram (
      .clk  (clk),
      .en   (c2g_en),
      .we   (c2g_we),
      .addr (c2g_addr),
      .wdata(c2g_wdata),
      .rdata(c2g_rd_data)
  );

  // Qubit-to-check banks, bank = qubit mod 8
  // The seed reads one qubit through its bank, and the readout walk reads
  // one row of every bank. The two never run in the same round.
  reg [BOL_READOUT_BANK_W-1:0] q2c_bank_reg;
  wire [BOL_READOUT_BANK_W-1:0] q2c_rd_bank = q2c_rd_index[BOL_READOUT_BANK_W-1:0];
  wire [Q2C_ADDR_W-1:0] q2c_rd_row = q2c_rd_index[BOL_READOUT_BANK_W+:Q2C_ADDR_W];
  wire [BOL_READOUT_BANK_W-1:0] q2c_wr_bank = wr_index[BOL_READOUT_BANK_W-1:0];
  wire [Q2C_ADDR_W-1:0] q2c_wr_row = wr_index[BOL_READOUT_BANK_W+:Q2C_ADDR_W];
  wire [Q2C_ADDR_W-1:0] walk_row = walk_rd_row[Q2C_ADDR_W-1:0];
  wire q2c_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < Q2C_ROWS);
  wire [BOL_Q2C_W-1:0] q2c_wdata = clear_busy_reg ? {BOL_Q2C_W{1'b0}} : wr_entry[BOL_Q2C_W-1:0];

  // Remember the bank of the seed's read
  always @(posedge clk) begin
    if (!rst_n) begin
      q2c_bank_reg <= {BOL_READOUT_BANK_W{1'b0}};
    end else if (q2c_rd_en) begin
      q2c_bank_reg <= q2c_rd_bank;
    end
  end

  genvar q2c_bank;
  generate
    for (q2c_bank = 0; q2c_bank < BOL_READOUT_BANKS; q2c_bank = q2c_bank + 1) begin : g_q2c_bank
      localparam [BOL_READOUT_BANK_W-1:0] BANK_ID = q2c_bank;
      wire bank_wr_hit = wr_qubit_hit && (q2c_wr_bank == BANK_ID);
      wire bank_seed_hit = q2c_rd_en && (q2c_rd_bank == BANK_ID);
      wire bank_en = clear_busy_reg ? q2c_clear_en : (bank_wr_hit || walk_rd_en || bank_seed_hit);
      wire bank_we = clear_busy_reg || bank_wr_hit;
      wire [Q2C_ADDR_W-1:0] bank_addr = clear_busy_reg ? clear_row_reg[Q2C_ADDR_W-1:0] :
          bank_wr_hit ? q2c_wr_row : walk_rd_en ? walk_row : q2c_rd_row;

      bol_ram_sp #(
          .WIDTH(BOL_Q2C_W),
          .DEPTH(Q2C_DEPTH)
      ) u_q2c_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(q2c_wdata),
          .rdata(walk_rd_data[BOL_Q2C_W*q2c_bank+:BOL_Q2C_W])
      );
    end
  endgenerate

  assign q2c_rd_data = walk_rd_data[BOL_Q2C_W*q2c_bank_reg+:BOL_Q2C_W];

  // Remember bank per adjacency port
  integer port;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_bank_reg <= {BANK_SEL_W{1'b0}};
    end else begin
      for (port = 0; port < NUM_ENGINES; port = port + 1) begin
        if (adj_rd_en[port]) begin
          port_bank_reg[BOL_ADJ_BANK_W*port+:BOL_ADJ_BANK_W] <=
              adj_bank(adj_rd_index[BOL_GEN_W*port+:BOL_GEN_W]);
        end
      end
    end
  end

  // Adjacency banks
  wire [BOL_ADJ_BANK_W-1:0] wr_bank = adj_bank(wr_gen);
  wire [ADJ_ADDR_W-1:0] wr_row = adj_row(wr_gen);
  wire [BOL_ADJ_BANKS*BOL_ADJ_W-1:0] bank_rdata;

  genvar bank;
  genvar engine;
  generate
    for (bank = 0; bank < BOL_ADJ_BANKS; bank = bank + 1) begin : g_adj_bank
      localparam [BOL_ADJ_BANK_W-1:0] BANK_ID = bank;
      wire [NUM_ENGINES-1:0] port_hit;
      wire [NUM_ENGINES*ADJ_ADDR_W-1:0] port_row;
      wire [ADJ_ADDR_W-1:0] read_row;
      wire bank_wr_hit = wr_gen_hit && (wr_bank == BANK_ID);
      wire bank_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < ADJ_ROWS);
      wire bank_en;
      wire bank_we;
      wire [ADJ_ADDR_W-1:0] bank_addr;
      wire [BOL_ADJ_W-1:0] bank_wdata;

      // Route enabled ports to this bank
      for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_port
        wire [BOL_GEN_W-1:0] port_gen = adj_rd_index[BOL_GEN_W*engine+:BOL_GEN_W];
        assign port_hit[engine] = adj_rd_en[engine] && (adj_bank(port_gen) == BANK_ID);
        assign port_row[ADJ_ADDR_W*engine+:ADJ_ADDR_W] = port_hit[engine] ? adj_row(
            port_gen
        ) : {ADJ_ADDR_W{1'b0}};
      end

      // Merge the one-hot port rows
      reg [ADJ_ADDR_W-1:0] merged_row;
      integer index;
      always @* begin
        merged_row = {ADJ_ADDR_W{1'b0}};
        for (index = 0; index < NUM_ENGINES; index = index + 1) begin
          merged_row = merged_row | port_row[ADJ_ADDR_W*index+:ADJ_ADDR_W];
        end
      end
      assign read_row = merged_row;

      assign bank_en = clear_busy_reg ? bank_clear_en : (bank_wr_hit || (|port_hit));
      assign bank_we = clear_busy_reg || bank_wr_hit;
      assign bank_addr = clear_busy_reg ? clear_row_reg[ADJ_ADDR_W-1:0] :
          bank_wr_hit ? wr_row : read_row;
      assign bank_wdata = clear_busy_reg ? {BOL_ADJ_W{1'b0}} : wr_entry[BOL_ADJ_W-1:0];

      bol_ram_sp #(
          .WIDTH(BOL_ADJ_W),
          .DEPTH(ADJ_DEPTH)
      ) u_adj_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[BOL_ADJ_W*bank+:BOL_ADJ_W])
      );
    end

    // Return each port the bank it read
    // A port's data is held only until its bank is read again, which may be
    // through another port, so callers take adjacency data in the cycle after
    // the read.
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_adj_out
      wire [BOL_ADJ_BANK_W-1:0] read_bank = port_bank_reg[BOL_ADJ_BANK_W*engine+:BOL_ADJ_BANK_W];
      assign adj_rd_data[BOL_ADJ_W*engine+:BOL_ADJ_W] = bank_rdata[BOL_ADJ_W*read_bank+:BOL_ADJ_W];
    end
  endgenerate

endmodule
