# =============================================================================
# test_cdc_gate_reset.py : compensator netlist out of reset from X
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb.types import LogicArray

CLK_PERIOD_PS = 1875
RESET_CYCLES = 8
IDLE_CYCLES = 200

CONTROL_OUTPUTS = ("out_valid_o", "pready_o", "pslverr_o", "irq_o")
DATA_INPUTS = ("adc_xi_i", "adc_xq_i", "adc_yi_i", "adc_yq_i",
               "paddr_i", "pwrite_i", "pwdata_i", "pstrb_i", "pprot_i")


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_from_x(dut):
    """Registers start unknown and the data inputs stay unknown while both
    ports are idle. Every control output must be known in reset and in every
    cycle after its release."""

    # idle controls, unknown data
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.adc_valid_i.value = 0
    for name in DATA_INPUTS:
        port = getattr(dut, name)
        port.value = LogicArray("X" * len(port))

    # reset asserted before the first edge
    dut.rst_n.value = 0
    await Timer(CLK_PERIOD_PS // 8, unit="ps")
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2 + 1).start(start_high=False)

    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    held = unknown_outputs(dut)
    assert not held, f"unknown in reset after {RESET_CYCLES} clocks: {', '.join(held)}"

    dut.rst_n.value = 1
    faults = []
    for cycle in range(1, IDLE_CYCLES + 1):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        if unknown:
            faults.append(f"cycle {cycle} after release: {', '.join(unknown)}")
    assert not faults, f"{len(faults)} cycles with unknown control outputs, first: {faults[:4]}"
    dut._log.info(f"control outputs known in reset and for {IDLE_CYCLES} cycles after its release")
