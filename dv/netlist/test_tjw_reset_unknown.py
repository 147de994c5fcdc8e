"""Reset of a gate netlist started from unknown values."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_PERIOD_PS = 2604
RESET_CYCLES = 10
CHECK_CYCLES = 64

# Valid and ready outputs, low all through reset
HANDSHAKES = ["s_axis_seg_tready", "m_axis_verdict_tvalid",
              "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
              "s_axi_dict_awready", "s_axi_dict_wready", "s_axi_dict_bvalid"]

# Known once reset is over
CONTROLS = HANDSHAKES + ["irq", "s_axil_bresp", "s_axil_rresp", "s_axi_dict_bresp", "s_axi_dict_bid"]

INPUTS = ["s_axis_seg_tvalid", "s_axis_seg_tdata", "s_axis_seg_tkeep", "s_axis_seg_tuser",
          "m_axis_verdict_tready",
          "s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
          "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
          "s_axil_rready",
          "s_axi_dict_awvalid", "s_axi_dict_awid", "s_axi_dict_awaddr", "s_axi_dict_awlen",
          "s_axi_dict_awsize", "s_axi_dict_awburst", "s_axi_dict_wvalid", "s_axi_dict_wdata",
          "s_axi_dict_wstrb", "s_axi_dict_wlast", "s_axi_dict_bready"]


def unknown(dut, names):
    return [f"{name}={getattr(dut, name).value}" for name in names
            if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Hold reset with idle inputs, then watch the control outputs with the block idle."""
    errors = []
    dut.clk.value = 0
    dut.rst_n.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start())

    # Sampled away from the edges, from the first edge with rst_n low on
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        for name in HANDSHAKES:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                errors.append(f"reset cycle {cycle}: {name}={value}")
    dut.rst_n.value = 1

    for cycle in range(CHECK_CYCLES):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        errors += [f"cycle {cycle} after reset: {text}" for text in unknown(dut, CONTROLS)]

    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} unknown or raised control outputs"
