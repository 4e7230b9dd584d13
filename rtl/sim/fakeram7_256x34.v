// Model of the 256 x 34 ASAP7 RAM macro

module fakeram7_256x34 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer WORDS = 256;
  localparam integer BITS = 34;
  localparam integer ADDR_W = 8;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Access array
  // Every enabled cycle reads the row, so a write returns its old contents.
  // An idle cycle leaves the output unknown, as the macro does not hold it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {BITS{1'bx}};
    end
  end

endmodule
