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

  // Macro catalogue
  // Arrays up to FLOP_MAX_BITS stay in flops, which is also the largest
  // memory the layout flow accepts. Each macro is charged MACRO_COST_BITS on
  // top of its capacity for its halo and read mux, so a table is not tiled
  // from dozens of small macros to save a few bits.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_COST_BITS = 1024;
  localparam integer MACRO_KINDS = 5;
  localparam integer KIND_32X46 = 0;
  localparam integer KIND_64X28 = 1;
  localparam integer KIND_128X64 = 2;
  localparam integer KIND_256X32 = 3;
  localparam integer KIND_256X34 = 4;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_32X46:  macro_depth = 32;
        KIND_64X28:  macro_depth = 64;
        KIND_128X64: macro_depth = 128;
        default:     macro_depth = 256;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_32X46:  macro_width = 46;
        KIND_64X28:  macro_width = 28;
        KIND_128X64: macro_width = 64;
        KIND_256X32: macro_width = 32;
        default:     macro_width = 34;
      endcase
    end
  endfunction

  // Cost of tiling the array from one kind
  function integer tiling_cost;
    input integer kind;
    input integer width;
    input integer depth;
    integer rows;
    integer columns;
    begin
      rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
      columns = (width + macro_width(kind) - 1) / macro_width(kind);
      tiling_cost = rows * columns * (macro_depth(kind) * macro_width(kind) + MACRO_COST_BITS);
    end
  endfunction

  // Pick the cheapest kind
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        if (tiling_cost(kind, width, depth) < tiling_cost(best_kind, width, depth)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

  localparam integer KIND = best_kind(WIDTH, DEPTH);
  localparam integer MACRO_DEPTH = macro_depth(KIND);
  localparam integer MACRO_WIDTH = macro_width(KIND);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer ROW_SLOTS = 1 << ROW_W;
  localparam integer TILE_W = COLUMNS * MACRO_WIDTH;

  genvar row_index;
  genvar column;
  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Access array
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
    end else begin : g_macros
      // The row select takes only the address bits above the macro's own.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_W+MACRO_ADDR_W-1:0] addr_wide = {{MACRO_ADDR_W{1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] macro_addr = addr_wide[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] row = (ROWS > 1) ? addr_wide[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
      wire read = en && !we;
      reg [TILE_W-1:0] wdata_pad;
      // Pad columns of the last macro are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_SLOTS*TILE_W-1:0] macro_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WIDTH-1:0] fresh_rdata;
      reg read_reg;
      reg [WIDTH-1:0] hold_reg;

      // Pad write data
      always @* begin
        wdata_pad = {TILE_W{1'b0}};
        wdata_pad[WIDTH-1:0] = wdata;
      end

      // Tile macros
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire select = en && (row == row_index);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[MACRO_WIDTH*column+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          case (KIND)
            KIND_32X46: begin : g_32x46
              fakeram_32x46 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            KIND_64X28: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            KIND_128X64: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            KIND_256X32: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            KIND_256X34: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase

          assign macro_rdata[TILE_W*row_index+MACRO_WIDTH*column+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Tie off missing rows
      for (row_index = ROWS; row_index < ROW_SLOTS; row_index = row_index + 1) begin : g_no_row
        assign macro_rdata[TILE_W*row_index+:TILE_W] = {TILE_W{1'b0}};
      end

      // Flag read
      // The wrapper has no reset, so read_reg starts unknown. Only rdata
      // before the first read depends on it, and that is undefined anyway.
      always @(posedge clk) begin
        read_reg <= read;
      end

      // Select read row
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (read) begin
            read_row_reg <= row;
          end
        end

        assign fresh_rdata = macro_rdata[TILE_W*read_row_reg+:WIDTH];
      end else begin : g_one_row
        assign fresh_rdata = macro_rdata[WIDTH-1:0];
      end

      // Hold last read data
      // A macro drives its output only in the cycle after an access, and a
      // write returns the old row, so rdata comes from hold_reg after that
      // cycle.
      always @(posedge clk) begin
        if (read_reg) begin
          hold_reg <= fresh_rdata;
        end
      end

      assign rdata = read_reg ? fresh_rdata : hold_reg;
    end
  endgenerate

endmodule
