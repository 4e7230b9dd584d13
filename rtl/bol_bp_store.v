// BP posterior store

module bol_bp_store (
    clk,
    rst_n,
    init,
    prior,
    port_valid,
    port_row,
    port_offset,
    port_posterior,
    write_posterior,
    fault,
    sign_row,
    sign_bits
);

  parameter integer MAX_QUBITS = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Geometry
  localparam integer BANKS = BOL_BP_BANKS;
  localparam integer PROCS = BOL_BP_PROCS;
  localparam integer PROC_W = BOL_BP_PROC_W;
  localparam integer PORTS = BOL_BP_PORTS;
  localparam integer ALL_PORTS = PROCS * PORTS;
  localparam integer OFFSET_W = BOL_BP_PORT_OFFSET_W;
  localparam integer PORT_BANKS = BOL_BP_PORT_BANKS;
  localparam integer POST_W = BOL_BP_POST_W;
  localparam integer ROW_W = BOL_BP_ROW_W;
  localparam integer ROWS = MAX_QUBITS / BANKS;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer BANK_W = BOL_BP_BANK_W;
  localparam integer PORT_W = BANK_W - OFFSET_W;
  localparam integer SLOT_W = BANK_W + ROW_ADDR_W;
  localparam integer SLOTS = 1 << SLOT_W;

  // A read at pipeline stage 0 is written back at stage DELAY
  localparam integer DELAY = BOL_BP_DELAY;

  input wire clk;
  input wire rst_n;
  input wire init;
  input wire [BOL_BP_PRIOR_W-1:0] prior;
  input wire [ALL_PORTS-1:0] port_valid;
  input wire [ALL_PORTS*ROW_W-1:0] port_row;
  input wire [ALL_PORTS*OFFSET_W-1:0] port_offset;
  output wire [ALL_PORTS*POST_W-1:0] port_posterior;
  input wire [ALL_PORTS*POST_W-1:0] write_posterior;
  output wire fault;
  input wire [ROW_ADDR_W-1:0] sign_row;
  output wire [BANKS-1:0] sign_bits;

  // Posteriors and pending bits, indexed {bank, row} inside the store
  // Rows at and above ROWS exist only when ROWS is not a power of two. The
  // loader refuses a schedule that names them, so they are never read.
  // Flat vectors keep these in flops rather than a memory.
  reg [SLOTS*POST_W-1:0] posterior_reg;
  reg [SLOTS-1:0] pending_reg;
  reg fault_reg;

  // Bank access pipeline: valid, row and source processor per bank
  localparam integer STAGES = DELAY + 1;
  localparam integer ROWS_W = BANKS * ROW_ADDR_W;
  localparam integer SOURCES_W = BANKS * PROC_W;
  reg [STAGES*BANKS-1:0] access_valid_reg;
  reg [STAGES*ROWS_W-1:0] access_row_reg;
  reg [STAGES*SOURCES_W-1:0] access_source_reg;
  reg [ALL_PORTS*OFFSET_W-1:0] port_offset_reg;

  // Route each port to its bank (read switch, address side)
  // The loader refuses two ports on one bank in one beat, so each bank sees
  // at most one request and the OR below acts as a one-hot select.
  reg [BANKS-1:0] request_valid;
  reg [BANKS*ROW_ADDR_W-1:0] request_row;
  reg [BANKS*PROC_W-1:0] request_source;

  always @(*) begin : p_request
    integer bank;
    integer proc;
    integer index;
    reg hit;
    request_valid  = {BANKS{1'b0}};
    request_row    = {(BANKS * ROW_ADDR_W) {1'b0}};
    request_source = {(BANKS * PROC_W) {1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (proc = 0; proc < PROCS; proc = proc + 1) begin
        index = proc * PORTS + bank / PORT_BANKS;
        hit = port_valid[index] && port_offset[index*OFFSET_W+:OFFSET_W] == bank[OFFSET_W-1:0];
        request_valid[bank] = request_valid[bank] | hit;
        request_row[bank*ROW_ADDR_W+:ROW_ADDR_W] = request_row[bank*ROW_ADDR_W+:ROW_ADDR_W] |
            ({ROW_ADDR_W{hit}} & port_row[index*ROW_W+:ROW_ADDR_W]);
        request_source[bank*PROC_W+:PROC_W] = request_source[bank*PROC_W+:PROC_W] |
            ({PROC_W{hit}} & proc[PROC_W-1:0]);
      end
    end
  end

  // Advance the access pipeline
  always @(posedge clk) begin
    if (!rst_n || init) begin
      access_valid_reg <= {(STAGES * BANKS) {1'b0}};
    end else begin
      access_valid_reg <= {access_valid_reg[DELAY*BANKS-1:0], request_valid};
    end
  end

  always @(posedge clk) begin
    access_row_reg <= {access_row_reg[DELAY*ROWS_W-1:0], request_row};
    access_source_reg <= {access_source_reg[DELAY*SOURCES_W-1:0], request_source};
    port_offset_reg <= port_offset;
  end

  // Read each bank at its requested row
  wire [BANKS-1:0] read_valid = access_valid_reg[0+:BANKS];
  wire [ROWS_W-1:0] read_row = access_row_reg[0+:ROWS_W];
  reg [BANKS*POST_W-1:0] bank_data;
  reg [BANKS-1:0] pending_hit;
  reg [SLOTS-1:0] pending_set;

  always @(*) begin : p_bank_read
    integer bank;
    reg [SLOT_W-1:0] slot;
    pending_set = {SLOTS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      slot = {bank[BANK_W-1:0], read_row[bank*ROW_ADDR_W+:ROW_ADDR_W]};
      bank_data[bank*POST_W+:POST_W] = posterior_reg[slot*POST_W+:POST_W];
      pending_hit[bank] = read_valid[bank] && pending_reg[slot];
      pending_set[slot] = read_valid[bank];
    end
  end

  // Return bank data to the ports (read switch, data side)
  reg [ALL_PORTS*POST_W-1:0] port_data;

  always @(*) begin : p_port_return
    integer index;
    reg [BANK_W-1:0] bank;
    for (index = 0; index < ALL_PORTS; index = index + 1) begin
      bank = {index[PORT_W-1:0], port_offset_reg[index*OFFSET_W+:OFFSET_W]};
      port_data[index*POST_W+:POST_W] = bank_data[bank*POST_W+:POST_W];
    end
  end

  assign port_posterior = port_data;

  // Select each bank's write-back from its source processor (write switch)
  wire [BANKS-1:0] write_valid = access_valid_reg[DELAY*BANKS+:BANKS];
  wire [ROWS_W-1:0] write_row = access_row_reg[DELAY*ROWS_W+:ROWS_W];
  wire [SOURCES_W-1:0] write_source = access_source_reg[DELAY*SOURCES_W+:SOURCES_W];
  reg [BANKS*POST_W-1:0] write_data;
  reg [SLOTS-1:0] pending_clear;

  always @(*) begin : p_write_switch
    integer bank;
    reg [PROC_W+PORT_W-1:0] index;
    pending_clear = {SLOTS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      index = {write_source[bank*PROC_W+:PROC_W], bank[BANK_W-1:OFFSET_W]};
      write_data[bank*POST_W+:POST_W] = write_posterior[index*POST_W+:POST_W];
      pending_clear[{bank[BANK_W-1:0], write_row[bank*ROW_ADDR_W+:ROW_ADDR_W]}] = write_valid[bank];
    end
  end

  // Update posteriors
  always @(posedge clk) begin : p_posteriors
    integer bank;
    integer row;
    if (init) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        for (row = 0; row < ROWS; row = row + 1) begin
          posterior_reg[{bank[BANK_W-1:0], row[ROW_ADDR_W-1:0]}*POST_W+:POST_W] <= {1'b0, prior};
        end
      end
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (write_valid[bank]) begin
          posterior_reg[{bank[BANK_W-1:0], write_row[bank*ROW_ADDR_W+:ROW_ADDR_W]}*POST_W+:POST_W] <=
              write_data[bank*POST_W+:POST_W];
        end
      end
    end
  end

  // Track pending slots and flag a read of one
  // A read and a write-back of one slot in one beat is already a fault, so
  // the order of set and clear there does not matter.
  always @(posedge clk) begin
    if (!rst_n || init) begin
      pending_reg <= {SLOTS{1'b0}};
      fault_reg   <= 1'b0;
    end else begin
      pending_reg <= (pending_reg & ~pending_clear) | pending_set;
      if (pending_hit != {BANKS{1'b0}}) begin
        fault_reg <= 1'b1;
      end
    end
  end

  assign fault = fault_reg;

  // Gather one row of sign bits for the seed
  reg [BANKS-1:0] sign_gather;

  always @(*) begin : p_sign_row
    integer bank;
    reg [POST_W-1:0] value;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      value = posterior_reg[{bank[BANK_W-1:0], sign_row}*POST_W+:POST_W];
      sign_gather[bank] = value[POST_W-1];
    end
  end

  assign sign_bits = sign_gather;

endmodule
