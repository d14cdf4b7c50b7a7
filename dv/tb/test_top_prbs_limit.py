# =============================================================================
# test_top_prbs_limit.py : PRBS error registers at the counter limit
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from nnq_env import NnqEnv, build_options

COUNT_W = 32
COUNT_MAX = (1 << COUNT_W) - 1


@cocotb.test()
async def prbs_err_at_limit(dut):
    """Both counters are written to 2^32 - 1 from the testbench with no beat
    in flight. PRBS_ERR_X and PRBS_ERR_Y read every bit set, keep the value
    through writes with some strobes clear, and clear one at a time on a
    write with all four strobes."""
    env = NnqEnv(dut, max_cycles=5000)
    await env.start()
    assert build_options()[1], "the counters exist only in a build with the checker"

    # No ADC beat is driven, so nothing reaches the checker
    counter = dut.u_prbs_check.g_checker.count_q
    await FallingEdge(dut.clk)
    counter.value = (COUNT_MAX << COUNT_W) | COUNT_MAX
    await env.wait_cycles(2)
    assert int(counter.value) == (COUNT_MAX << COUNT_W) | COUNT_MAX

    await env.read("PRBS_ERR_X", expect=COUNT_MAX)
    await env.read("PRBS_ERR_Y", expect=COUNT_MAX)

    # Partial strobes leave both counters alone
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        await env.write("PRBS_ERR_X", 0, strb)
        await env.write("PRBS_ERR_Y", 0, strb)
    await env.read("PRBS_ERR_X", expect=COUNT_MAX)
    await env.read("PRBS_ERR_Y", expect=COUNT_MAX)

    # Full writes, X first
    await env.write("PRBS_ERR_X", 0x5A5A5A5A)
    await env.read("PRBS_ERR_X", expect=0)
    await env.read("PRBS_ERR_Y", expect=COUNT_MAX)
    await env.write("PRBS_ERR_Y", COUNT_MAX)
    await env.read("PRBS_ERR_X", expect=0)
    await env.read("PRBS_ERR_Y", expect=0)

    await env.wait_cycles(4)
    env.check()
