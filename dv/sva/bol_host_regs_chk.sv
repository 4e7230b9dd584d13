// Host register soft mode and LLR table checker

module bol_host_regs_chk #(
    parameter integer HAS_SOFT = 0,
    parameter integer REG_ADDR_W = 8,
    parameter integer PARAMS_W = 188,
    parameter integer SOFT_BIT = 75,
    parameter integer LLR_LSB = 76,
    parameter integer LLR_TABLE_W = 112,
    parameter logic [REG_ADDR_W-1:0] SOFT_ADDR = 8'h7C
) (
    input logic clk,
    input logic rst_n,
    input logic write_fire,
    input logic [REG_ADDR_W-1:0] write_addr,
    input logic soft_value_ok,
    input logic soft_reg,
    input logic llr_apply,
    input logic [LLR_TABLE_W-1:0] llr_shadow_reg,
    input logic [LLR_TABLE_W-1:0] llr_table_reg,
    input logic [PARAMS_W-1:0] params
);

  // Hold the checks off until reset has been seen
  // The block's resets pass through registers, which hold arbitrary values
  // before the first clock edges.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic soft_refused;
  assign soft_refused = write_fire && write_addr == SOFT_ADDR && !soft_value_ok;

  // SOFT stays 0 without soft reliabilities, and a refused write keeps it
  if (HAS_SOFT == 0) begin : g_no_soft
    soft_off_without_soft :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !soft_reg && !params[SOFT_BIT])
    else $error("%m: SOFT set in a build without soft reliabilities");

    // Cover a refused write only where SOFT can be refused
    cp_soft_refused :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) soft_refused);
  end else begin : g_soft
    soft_never_refused :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !soft_refused)
    else $error("%m: a SOFT write refused in a build with soft reliabilities");
  end

  soft_kept_when_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) soft_refused |=> $stable(
      soft_reg
  ))
  else $error("%m: a refused SOFT write changed the register");

  // Change the active table only by a whole copy of the shadow table
  llr_table_only_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !llr_apply |=> $stable(
      llr_table_reg
  ))
  else $error("%m: the active LLR table changed without LLR_APPLY");

  llr_apply_copies_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      llr_apply |=> llr_table_reg == $past(
      llr_shadow_reg
  ))
  else $error("%m: LLR_APPLY did not copy the whole shadow table");

  // Send SOFT and the active table with the round parameters
  params_carry_soft :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      params[SOFT_BIT] == soft_reg && params[LLR_LSB+:LLR_TABLE_W] == llr_table_reg)
  else $error("%m: the parameter bundle differs from SOFT or the active LLR table");

endmodule

bind bol_host_regs_file bol_host_regs_chk #(
    .HAS_SOFT(HAS_SOFT),
    .REG_ADDR_W(BOL_REG_ADDR_W),
    .PARAMS_W(BOL_PARAMS_W),
    .SOFT_BIT(BOL_PRM_SOFT_BIT),
    .LLR_LSB(BOL_PRM_LLR_LSB),
    .LLR_TABLE_W(BOL_LLR_TABLE_W),
    .SOFT_ADDR(BOL_REG_SOFT)
) u_host_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_fire(write_fire),
    .write_addr(write_addr),
    .soft_value_ok(soft_value_ok),
    .soft_reg(soft_reg),
    .llr_apply(llr_apply),
    .llr_shadow_reg(llr_shadow_reg),
    .llr_table_reg(llr_table_reg),
    .params(params)
);
