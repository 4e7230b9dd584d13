// Single-port RAM wrapper

module bol_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer WIDTH = 32;
  parameter integer DEPTH = 64;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Access array
  // A write leaves rdata unchanged, as the macros do, so the last read is
  // held until the next read.
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
