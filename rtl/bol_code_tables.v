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
  input wire [BOL_QUBIT_W-1:0] wr_index;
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
  localparam integer BANK_SEL_W = NUM_ENGINES * BOL_ADJ_BANKS;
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
  reg clear_tail_reg;
  reg [CLEAR_W-1:0] clear_row_reg;
  reg [BANK_SEL_W-1:0] port_bank_reg;

  // Write bus at the lane
  reg in_valid_reg;
  reg [1:0] in_table_reg;
  // A build below the largest size addresses only the low index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BOL_QUBIT_W-1:0] in_index_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BOL_ENTRY_W-1:0] in_data_reg;

  // Register the write bus
  // Each table group below registers the write again from these flops, so
  // that no flop drives the RAM pins of more than one group. A write lands
  // two cycles after it arrives. A clear drops a write still in flight,
  // which it would zero anyway.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      in_table_reg <= wr_table;
      in_index_reg <= wr_index;
      in_data_reg  <= wr_data;
    end
  end

  // Only the low index bits address the tables, and the check and qubit
  // entries use only the low part of the write bus.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOL_GEN_W-1:0] wr_gen = in_index_reg[BOL_GEN_W-1:0];
  wire [BOL_ENTRY_W-1:0] wr_entry = in_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire wr_gen_hit = in_valid_reg && (in_table_reg == BOL_TABLE_GEN);
  wire wr_check_hit = in_valid_reg && (in_table_reg == BOL_TABLE_CHECK);
  wire wr_qubit_hit = in_valid_reg && (in_table_reg == BOL_TABLE_QUBIT);

  // Run clear row counter
  // The clear writes through the same write stages as the loader, so its
  // last row lands a cycle after the counter stops and clear_busy covers
  // that cycle too.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_reg <= 1'b0;
      clear_tail_reg <= 1'b0;
      clear_row_reg  <= {CLEAR_W{1'b0}};
    end else begin
      clear_tail_reg <= clear_busy_reg;
      if (clear) begin
        clear_busy_reg <= 1'b1;
        clear_row_reg  <= {CLEAR_W{1'b0}};
      end else if (clear_busy_reg) begin
        if (clear_row_reg == CLEAR_LAST) begin
          clear_busy_reg <= 1'b0;
        end
        clear_row_reg <= clear_row_reg + 1'b1;
      end
    end
  end

  assign clear_busy = clear_busy_reg || clear_tail_reg;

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

  reg g2q_write_reg;
  reg [GEN_ADDR_W-1:0] g2q_ones_reg;
  reg [GEN_ADDR_W-1:0] g2q_zeros_reg;
  reg [BOL_G2Q_W-1:0] g2q_data_reg;
  wire g2q_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < GEN_ROWS);

  wire g2q_write_next = clear_busy_reg ? g2q_clear_en : wr_gen_hit;
  wire [GEN_ADDR_W-1:0] g2q_addr_next = clear_busy_reg ? clear_row_reg[GEN_ADDR_W-1:0] :
      wr_gen[GEN_ADDR_W-1:0];

  // Stage generator-to-qubit write
  // The write address is held as the bits it forces to one and to zero, so
  // the address needs no select from the write flag, whose net also carries
  // the write enable of every macro.
  always @(posedge clk) begin
    if (!rst_n) begin
      g2q_write_reg <= 1'b0;
      g2q_ones_reg  <= {GEN_ADDR_W{1'b0}};
      g2q_zeros_reg <= {GEN_ADDR_W{1'b0}};
    end else begin
      g2q_write_reg <= g2q_write_next;
      g2q_ones_reg  <= g2q_write_next ? g2q_addr_next : {GEN_ADDR_W{1'b0}};
      g2q_zeros_reg <= g2q_write_next ? ~g2q_addr_next : {GEN_ADDR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (clear_busy_reg) begin
      g2q_data_reg <= {BOL_G2Q_W{1'b0}};
    end else if (wr_gen_hit) begin
      g2q_data_reg <= g2q_wr_entry;
    end
  end

  wire g2q_en = g2q_write_reg || g2q_rd_en;
  wire [GEN_ADDR_W-1:0] g2q_addr = g2q_ones_reg | (g2q_rd_index[GEN_ADDR_W-1:0] & ~g2q_zeros_reg);

  bol_ram_sp #(
      .WIDTH(BOL_G2Q_W),
      .DEPTH(MAX_GENS)
  ) u_g2q_ram (
      .clk  (clk),
      .en   (g2q_en),
      .we   (g2q_write_reg),
      .addr (g2q_addr),
      .wdata(g2q_data_reg),
      .rdata(g2q_rd_data)
  );

  // Check-to-generator table
  reg c2g_write_reg;
  reg [GEN_ADDR_W-1:0] c2g_ones_reg;
  reg [GEN_ADDR_W-1:0] c2g_zeros_reg;
  reg [BOL_C2G_W-1:0] c2g_data_reg;
  wire c2g_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < GEN_ROWS);

  wire c2g_write_next = clear_busy_reg ? c2g_clear_en : wr_check_hit;
  wire [GEN_ADDR_W-1:0] c2g_addr_next = clear_busy_reg ? clear_row_reg[GEN_ADDR_W-1:0] :
      wr_gen[GEN_ADDR_W-1:0];

  // Stage check-to-generator write
  // The write address is held as the bits it forces to one and to zero, so
  // the address needs no select from the write flag, whose net also carries
  // the write enable of every macro.
  always @(posedge clk) begin
    if (!rst_n) begin
      c2g_write_reg <= 1'b0;
      c2g_ones_reg  <= {GEN_ADDR_W{1'b0}};
      c2g_zeros_reg <= {GEN_ADDR_W{1'b0}};
    end else begin
      c2g_write_reg <= c2g_write_next;
      c2g_ones_reg  <= c2g_write_next ? c2g_addr_next : {GEN_ADDR_W{1'b0}};
      c2g_zeros_reg <= c2g_write_next ? ~c2g_addr_next : {GEN_ADDR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (clear_busy_reg) begin
      c2g_data_reg <= {BOL_C2G_W{1'b0}};
    end else if (wr_check_hit) begin
      c2g_data_reg <= wr_entry[BOL_C2G_W-1:0];
    end
  end

  wire c2g_en = c2g_write_reg || c2g_rd_en;
  wire [GEN_ADDR_W-1:0] c2g_addr = c2g_ones_reg | (c2g_rd_index[GEN_ADDR_W-1:0] & ~c2g_zeros_reg);

  bol_ram_sp #(
      .WIDTH(BOL_C2G_W),
      .DEPTH(MAX_GENS)
  ) u_c2g_ram (
      .clk  (clk),
      .en   (c2g_en),
      .we   (c2g_write_reg),
      .addr (c2g_addr),
      .wdata(c2g_data_reg),
      .rdata(c2g_rd_data)
  );

  // Qubit-to-check banks, bank = qubit mod 8
  // The seed reads one qubit through its bank, and the readout walk reads
  // one row of every bank. The two never run in the same round.
  reg [BOL_READOUT_BANK_W-1:0] q2c_bank_reg;
  reg [BOL_READOUT_BANKS-1:0] q2c_write_reg;
  reg [Q2C_ADDR_W-1:0] q2c_row_reg;
  reg [BOL_Q2C_W-1:0] q2c_data_reg;
  wire [BOL_READOUT_BANK_W-1:0] q2c_rd_bank = q2c_rd_index[BOL_READOUT_BANK_W-1:0];
  wire [Q2C_ADDR_W-1:0] q2c_rd_row = q2c_rd_index[BOL_READOUT_BANK_W+:Q2C_ADDR_W];
  wire [BOL_READOUT_BANK_W-1:0] q2c_wr_bank = in_index_reg[BOL_READOUT_BANK_W-1:0];
  wire [Q2C_ADDR_W-1:0] q2c_wr_row = in_index_reg[BOL_READOUT_BANK_W+:Q2C_ADDR_W];
  wire [BOL_READOUT_BANKS-1:0] q2c_wr_select = {
    {(BOL_READOUT_BANKS - 1) {1'b0}}, wr_qubit_hit
  } << q2c_wr_bank;
  wire [Q2C_ADDR_W-1:0] walk_row = walk_rd_row[Q2C_ADDR_W-1:0];
  wire q2c_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < Q2C_ROWS);

  // Stage qubit-to-check write
  always @(posedge clk) begin
    if (!rst_n) begin
      q2c_write_reg <= {BOL_READOUT_BANKS{1'b0}};
    end else begin
      q2c_write_reg <= clear_busy_reg ? {BOL_READOUT_BANKS{q2c_clear_en}} : q2c_wr_select;
    end
  end

  always @(posedge clk) begin
    if (clear_busy_reg) begin
      q2c_row_reg  <= clear_row_reg[Q2C_ADDR_W-1:0];
      q2c_data_reg <= {BOL_Q2C_W{1'b0}};
    end else if (wr_qubit_hit) begin
      q2c_row_reg  <= q2c_wr_row;
      q2c_data_reg <= wr_entry[BOL_Q2C_W-1:0];
    end
  end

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
      wire bank_write = q2c_write_reg[q2c_bank];
      wire bank_seed_hit = q2c_rd_en && (q2c_rd_bank == BANK_ID);
      wire bank_en = bank_write || walk_rd_en || bank_seed_hit;
      wire [Q2C_ADDR_W-1:0] bank_addr = bank_write ? q2c_row_reg : walk_rd_en ? walk_row : q2c_rd_row;

      bol_ram_sp #(
          .WIDTH(BOL_Q2C_W),
          .DEPTH(Q2C_DEPTH)
      ) u_q2c_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(q2c_data_reg),
          .rdata(walk_rd_data[BOL_Q2C_W*q2c_bank+:BOL_Q2C_W])
      );
    end
  endgenerate

  assign q2c_rd_data = walk_rd_data[BOL_Q2C_W*q2c_bank_reg+:BOL_Q2C_W];

  // Remember bank per adjacency port, one-hot
  // The bank select steers every bit of the port's read data into the
  // engines' gathers, so it is held decoded to keep the decode off that
  // path.
  localparam [BOL_ADJ_BANKS-1:0] BANK_ZERO = 1;
  integer port;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_bank_reg <= {NUM_ENGINES{BANK_ZERO}};
    end else begin
      for (port = 0; port < NUM_ENGINES; port = port + 1) begin
        if (adj_rd_en[port]) begin
          port_bank_reg[BOL_ADJ_BANKS*port+:BOL_ADJ_BANKS] <= BANK_ZERO <<
              adj_bank(adj_rd_index[BOL_GEN_W*port+:BOL_GEN_W]);
        end
      end
    end
  end

  // Adjacency banks
  reg [BOL_ADJ_BANKS-1:0] adj_write_reg;
  reg [ADJ_ADDR_W-1:0] adj_row_reg;
  reg [BOL_ADJ_W-1:0] adj_data_reg;
  wire [BOL_ADJ_BANK_W-1:0] wr_bank = adj_bank(wr_gen);
  wire [ADJ_ADDR_W-1:0] wr_row = adj_row(wr_gen);
  wire [BOL_ADJ_BANKS-1:0] adj_wr_select = {{(BOL_ADJ_BANKS - 1) {1'b0}}, wr_gen_hit} << wr_bank;
  wire adj_clear_en = clear_busy_reg && ({1'b0, clear_row_reg} < ADJ_ROWS);
  wire [BOL_ADJ_BANKS*BOL_ADJ_W-1:0] bank_rdata;

  // Stage adjacency write
  always @(posedge clk) begin
    if (!rst_n) begin
      adj_write_reg <= {BOL_ADJ_BANKS{1'b0}};
    end else begin
      adj_write_reg <= clear_busy_reg ? {BOL_ADJ_BANKS{adj_clear_en}} : adj_wr_select;
    end
  end

  always @(posedge clk) begin
    if (clear_busy_reg) begin
      adj_row_reg  <= clear_row_reg[ADJ_ADDR_W-1:0];
      adj_data_reg <= {BOL_ADJ_W{1'b0}};
    end else if (wr_gen_hit) begin
      adj_row_reg  <= wr_row;
      adj_data_reg <= wr_entry[BOL_ADJ_W-1:0];
    end
  end

  genvar bank;
  genvar engine;
  generate
    for (bank = 0; bank < BOL_ADJ_BANKS; bank = bank + 1) begin : g_adj_bank
      localparam [BOL_ADJ_BANK_W-1:0] BANK_ID = bank;
      wire [NUM_ENGINES-1:0] port_hit;
      wire [NUM_ENGINES*ADJ_ADDR_W-1:0] port_row;
      wire [ADJ_ADDR_W-1:0] read_row;
      wire bank_write = adj_write_reg[bank];
      wire bank_en;
      wire [ADJ_ADDR_W-1:0] bank_addr;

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
      assign read_row  = merged_row;

      assign bank_en   = bank_write || (|port_hit);
      assign bank_addr = bank_write ? adj_row_reg : read_row;

      bol_ram_sp #(
          .WIDTH(BOL_ADJ_W),
          .DEPTH(ADJ_DEPTH)
      ) u_adj_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(adj_data_reg),
          .rdata(bank_rdata[BOL_ADJ_W*bank+:BOL_ADJ_W])
      );
    end

    // Return each port the bank it read
    // A port's data is held only until its bank is read again, which may be
    // through another port, so callers take adjacency data in the cycle after
    // the read.
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_adj_out
      wire [BOL_ADJ_BANKS-1:0] read_bank = port_bank_reg[BOL_ADJ_BANKS*engine+:BOL_ADJ_BANKS];
      reg [BOL_ADJ_W-1:0] read_data;

      always @(*) begin : p_read_data
        integer source;
        read_data = {BOL_ADJ_W{1'b0}};
        for (source = 0; source < BOL_ADJ_BANKS; source = source + 1) begin
          read_data = read_data | ({BOL_ADJ_W{read_bank[source]}} &
              bank_rdata[BOL_ADJ_W*source+:BOL_ADJ_W]);
        end
      end

      assign adj_rd_data[BOL_ADJ_W*engine+:BOL_ADJ_W] = read_data;
    end
  endgenerate

endmodule
