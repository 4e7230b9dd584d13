# Reset from unknown state

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PERIOD_PS = 1876
RESET_CYCLES = 16
CYCLES_AFTER_RESET = 8

CONTROL_OUTPUTS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_bvalid",
    "s_axis_syn_tready",
    "m_axis_cor_tvalid",
    "irq",
)

IDLE_INPUTS = (
    "s_axil_awaddr",
    "s_axil_awvalid",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_wvalid",
    "s_axil_bready",
    "s_axil_araddr",
    "s_axil_arvalid",
    "s_axil_rready",
    "s_axi_awid",
    "s_axi_awaddr",
    "s_axi_awlen",
    "s_axi_awsize",
    "s_axi_awburst",
    "s_axi_awvalid",
    "s_axi_wdata",
    "s_axi_wstrb",
    "s_axi_wlast",
    "s_axi_wvalid",
    "s_axi_bready",
    "s_axis_syn_tdata",
    "s_axis_syn_tlast",
    "s_axis_syn_tuser",
    "s_axis_syn_tvalid",
    "m_axis_cor_tready",
)


def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_control_outputs_known_after_reset(dut):
    # Hold every input idle and the reset low from the first edge, with no
    # register set beforehand
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()

    await FallingEdge(dut.clk)
    dut._log.info("before the first edge, unknown control outputs: %s", unknown(dut, CONTROL_OUTPUTS) or "none")

    # Check the control outputs at the end of the reset
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    during = unknown(dut, CONTROL_OUTPUTS)
    dut._log.info("after %d reset cycles, unknown control outputs: %s", RESET_CYCLES, during or "none")

    # Check them on every cycle after the reset is released
    dut.rst_n.value = 1
    after = set()
    for _ in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk)
        after.update(unknown(dut, CONTROL_OUTPUTS))
    dut._log.info("in %d cycles after reset, unknown control outputs: %s", CYCLES_AFTER_RESET,
                  sorted(after) or "none")

    assert not during, f"control outputs unknown at the end of reset: {during}"
    assert not after, f"control outputs unknown after reset: {sorted(after)}"
