// BP check state store

module bol_bp_proc_state (
    clk,
    rst_n,
    flush,
    state_read,
    check_ordinal,
    done_valid,
    done_ordinal,
    done_state,
    state_rdata_even,
    state_rdata_odd
);

  parameter integer MAX_GENS = 1024;

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAG_W = BOL_BP_MAG_W;
  localparam integer EDGE_W = BOL_BP_EDGE_W;
  localparam integer EDGES = BOL_BP_MAX_EDGES;

  // Check state: two scaled minima, index of the first, parity, edge signs
  localparam integer STATE_M1_LSB = 0;
  localparam integer STATE_M2_LSB = STATE_M1_LSB + MAG_W;
  localparam integer STATE_IDX_LSB = STATE_M2_LSB + MAG_W;
  localparam integer STATE_PAR_BIT = STATE_IDX_LSB + EDGE_W;
  localparam integer STATE_SGN_LSB = STATE_PAR_BIT + 1;
  localparam integer STATE_W = STATE_SGN_LSB + EDGES;

  // Check ordinals, split over two single-port banks by their low bit
  localparam integer PROC_CHECKS = bol_bp_proc_checks(MAX_GENS);
  localparam integer ORDINAL_W = $clog2(PROC_CHECKS);
  localparam integer STATE_DEPTH = PROC_CHECKS / 2;
  localparam integer STATE_ADDR_W = ORDINAL_W - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire state_read;
  input wire [ORDINAL_W-1:0] check_ordinal;
  input wire done_valid;
  input wire [ORDINAL_W-1:0] done_ordinal;
  input wire [STATE_W-1:0] done_state;
  output wire [STATE_W-1:0] state_rdata_even;
  output wire [STATE_W-1:0] state_rdata_odd;

  genvar stage;

  wire [STATE_ADDR_W-1:0] state_read_addr = check_ordinal[ORDINAL_W-1:1];

  // Store the check state
  // Reads take the bank port, so a write that meets a read on its bank waits
  // one cycle. Consecutive ordinals alternate banks and at most one check
  // starts and one ends per beat, so the held write always drains before the
  // bank is wanted again.
  reg [1:0] deferred_valid_reg;
  reg [STATE_ADDR_W-1:0] deferred_addr_reg[0:1];
  reg [STATE_W-1:0] deferred_data_reg[0:1];
  wire [1:0] bank_read;
  wire [1:0] bank_new_write;
  wire [1:0] bank_en;
  wire [1:0] bank_we;
  wire [STATE_ADDR_W-1:0] bank_addr[0:1];
  wire [STATE_W-1:0] bank_wdata[0:1];
  wire [STATE_W-1:0] bank_rdata[0:1];
  wire [STATE_ADDR_W-1:0] done_addr = done_ordinal[ORDINAL_W-1:1];

  generate
    for (stage = 0; stage < 2; stage = stage + 1) begin : g_state_bank
      assign bank_read[stage] = state_read && (check_ordinal[0] == stage);
      assign bank_new_write[stage] = done_valid && (done_ordinal[0] == stage);
      assign bank_en[stage] = bank_read[stage] || deferred_valid_reg[stage] || bank_new_write[stage];
      assign bank_we[stage] = !bank_read[stage];
      assign bank_addr[stage] = bank_read[stage] ? state_read_addr :
          deferred_valid_reg[stage] ? deferred_addr_reg[stage] : done_addr;
      assign bank_wdata[stage] = deferred_valid_reg[stage] ? deferred_data_reg[stage] : done_state;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          deferred_valid_reg[stage] <= 1'b0;
        end else begin
          deferred_valid_reg[stage] <= bank_read[stage] && bank_new_write[stage];
        end
      end

      always @(posedge clk) begin
        if (bank_read[stage] && bank_new_write[stage]) begin
          deferred_addr_reg[stage] <= done_addr;
          deferred_data_reg[stage] <= done_state;
        end
      end

      bol_ram_sp #(
          .WIDTH(STATE_W),
          .DEPTH(STATE_DEPTH)
      ) u_state (
          .clk  (clk),
          .en   (bank_en[stage]),
          .we   (bank_we[stage]),
          .addr (bank_addr[stage]),
          .wdata(bank_wdata[stage]),
          .rdata(bank_rdata[stage])
      );
    end
  endgenerate

  assign state_rdata_even = bank_rdata[0];
  assign state_rdata_odd  = bank_rdata[1];

endmodule
