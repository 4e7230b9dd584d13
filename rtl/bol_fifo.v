// Synchronous FIFO

module bol_fifo (
    clk,
    rst_n,
    push,
    push_data,
    full,
    free,
    pop,
    pop_data,
    empty
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 4;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer FREE_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [FREE_W-1:0] ALL_FREE = DEPTH[FREE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  output wire full;
  output wire [FREE_W-1:0] free;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;

  // Entries are held in flops, so keep DEPTH x WIDTH small. Arrays past
  // 4,096 bits belong behind a RAM wrapper.
  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];

  reg [ADDR_W-1:0] write_ptr_reg;
  reg [ADDR_W-1:0] read_ptr_reg;
  reg [FREE_W-1:0] free_reg;
  reg full_reg;
  reg empty_reg;

  wire push_accept;
  wire pop_accept;
  wire [ADDR_W-1:0] write_ptr_next;
  wire [ADDR_W-1:0] read_ptr_next;
  reg [FREE_W-1:0] free_next;

  assign push_accept = push & ~full_reg;
  assign pop_accept = pop & ~empty_reg;

  // Advance pointers
  assign write_ptr_next = (write_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : write_ptr_reg + 1'b1;
  assign read_ptr_next = (read_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_ptr_reg + 1'b1;

  // Count free entries
  always @* begin
    free_next = free_reg;
    if (push_accept & ~pop_accept) begin
      free_next = free_reg - 1'b1;
    end else if (pop_accept & ~push_accept) begin
      free_next = free_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {ADDR_W{1'b0}};
      read_ptr_reg <= {ADDR_W{1'b0}};
      free_reg <= ALL_FREE;
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      if (push_accept) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (pop_accept) begin
        read_ptr_reg <= read_ptr_next;
      end
      free_reg  <= free_next;
      full_reg  <= (free_next == {FREE_W{1'b0}});
      empty_reg <= (free_next == ALL_FREE);
    end
  end

  // Write entry
  always @(posedge clk) begin
    if (push_accept) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

  assign pop_data = entry_reg[read_ptr_reg];
  assign full = full_reg;
  assign free = free_reg;
  assign empty = empty_reg;

endmodule
