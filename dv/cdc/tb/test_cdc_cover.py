# =============================================================================
# test_cdc_cover.py : directed runs for the limits of the compensator
# =============================================================================

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

import cdc_model as cm
import cdc_seq as sq
import cdc_stim as st
from cdc_env import CdcEnv

SAT_MAX = (1 << cm.SAT_W) - 1
ACC_MAX = (1 << cm.MON_ACC_W) - 1


def extreme_table(rng, N):
    return rng.choice([-2048, 2047], size=(N, 2)).astype(np.int64)


def full_scale_beats(rng, count, S):
    return [rng.choice([-128, 127], size=(4, S)).astype(np.int64) for _ in range(count)]


# -----------------------------------------------------------------------------
# Monitor accumulators at their limit
# -----------------------------------------------------------------------------

@cocotb.test()
async def cover_monitor_limit(dut):
    """A tone at bins 0 and N/2 in both polarizations, taken by the eight
    even selects of pair 0, saturates the block tone and carries both
    accumulators to 2^48 - 1 within a window of 2^10 blocks."""
    env = CdcEnv(dut, max_cycles=400000)
    await env.start()
    N, S = env.N, env.S

    # H[0] and H[N/2] a quarter turn apart, so both parts of the tone saturate
    table = np.tile([2047, 2047], (N, 1)).astype(np.int64)
    table[N // 2] = (2047, 0)
    await sq.load_table(env, table)
    await env.write("CMD", cm.CMD_SWAP, expect_err=0)

    for index in range(cm.MON_SELS):
        await env.write(cm.mon_sel_addr(index), 0x100 if index < 8 else 0)
    log2_blocks = 10
    await env.write("MON_CTRL", 1 | (log2_blocks << 8))

    # Every even sample at 126 + 126j and every odd one at zero; a beat holds
    # an even count of samples, so the pattern is the same in every block
    beat = np.zeros((4, S), dtype=np.int64)
    beat[:, 0::2] = 126
    count = 2 << log2_blocks
    env.adc.play(st.interleave([beat] * count, st.continuous(count)))
    await sq.wait_model(env, lambda: env.model.mon_count == 1, "window result", 3 * count)
    await env.adc.wait_idle()
    await env.finish()

    for name in ("MON_X_LO", "MON_Y_LO"):
        await env.read(name, expect=ACC_MAX & 0xFFFFFFFF, expect_err=0)
    for name in ("MON_X_HI", "MON_Y_HI"):
        await env.read(name, expect=ACC_MAX >> 32, expect_err=0)
    env.cover("monitor_result")
    env.check()


# -----------------------------------------------------------------------------
# Saturation counters at their limit
# -----------------------------------------------------------------------------

@cocotb.test()
async def cover_counter_limit(dut):
    """Both counters are set just below 2^32 - 1 from the testbench with no
    beat in flight. Saturating beats carry them to the limit, where they
    hold through more additions and read all ones, and a write still clears
    each of them."""
    env = CdcEnv(dut, max_cycles=200000)
    await env.start()
    rng = np.random.default_rng(env.seed + 71)
    N, S = env.N, env.S

    # the swap waits for the first block
    await sq.load_table(env, extreme_table(rng, N))
    await env.write("CMD", cm.CMD_SWAP, expect_err=0)
    env.adc.play(full_scale_beats(rng, 2, S))
    await sq.wait_no_pending(env)
    await env.finish()

    # The model takes the same value in the same cycle, before its step
    start = SAT_MAX - 5
    await FallingEdge(dut.clk)
    dut.u_output.counter_q.value = (start << cm.SAT_W) | start
    env.model.sat_x = start
    env.model.sat_y = start
    await env.wait_cycles(2)
    await env.read("SAT_X", expect=start)
    await env.read("SAT_Y", expect=start)

    env.adc.play(full_scale_beats(rng, 8, S))
    await env.finish()
    await env.read("SAT_X", expect=SAT_MAX)
    await env.read("SAT_Y", expect=SAT_MAX)

    # cleared one at a time, the other one staying at the limit
    env.adc.play(full_scale_beats(rng, 4, S))
    await env.finish()
    await env.write("SAT_X", 0, strb=0x2)
    await env.read("SAT_X", expect=0)
    await env.read("SAT_Y", expect=SAT_MAX)
    await env.write("SAT_Y", 0)
    await env.read("SAT_Y", expect=0)
    env.cover("sat_x", "sat_y")
    env.check()


# -----------------------------------------------------------------------------
# Even half in the cycle after a cancelled swap
# -----------------------------------------------------------------------------

@cocotb.test()
async def cover_cancel_before_block(dut):
    """With a block every four cycles, a swap request lands in the idle
    cycles after an odd half and a commit cancels it in the cycle before the
    next even half, which must keep the old set. The engine's run then swaps
    its own set in."""
    env = CdcEnv(dut, max_cycles=200000)
    await env.start()
    rng = np.random.default_rng(env.seed + 72)
    N = env.N

    await sq.load_table(env, sq.random_table(rng, N, amp=1500))
    await env.write("BETA", int(rng.integers(0, 1 << 20)))
    sq.background_traffic(env, rng, 16 * N, pattern="one_clock")
    for _ in range(3):
        m = await sq.next_multiply(env, lead=6)
        swap = env.write_at("CMD", cm.CMD_SWAP, m + 1)
        commit = env.write_at("CMD", cm.CMD_COMMIT, m + 3)
        await env.wait_txn(swap)
        await env.wait_txn(commit)
        await sq.wait_no_pending(env)
        await sq.load_table(env, sq.random_table(rng, N, amp=1500))
    env.adc.stop()
    await env.finish()
    env.cover("swap_cancelled", "swap_engine")
    env.check()
