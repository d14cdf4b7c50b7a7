# =============================================================================
# test_cdc_monitor.py : monitor windows around swaps and settings writes
# =============================================================================

import numpy as np

import cocotb

import cdc_model as cm
import cdc_seq as sq
from cdc_env import CdcEnv, length


async def program_selects(env, rng, pair_range=None):
    pairs = env.N // 4 if pair_range is None else pair_range
    for index in range(cm.MON_SELS):
        enable = int(rng.random() < 0.7)
        await env.write(cm.mon_sel_addr(index), (enable << 8) | int(rng.integers(0, pairs)))


async def read_result(env):
    words = []
    for name in ("MON_STATUS", "MON_X_LO", "MON_X_HI", "MON_Y_LO", "MON_Y_HI"):
        words.append(await env.read(name, expect_err=0))
    return words


async def collect_results(env, count, limit=200000):
    """Read every result as its interrupt comes, count times."""
    results = []
    deadline = env.cycle + limit
    while len(results) < count and env.cycle < deadline:
        if env.model.irq_status & cm.IRQ_MONITOR:
            await env.write("IRQ_STATUS", cm.IRQ_MONITOR)
            results.append(await read_result(env))
        else:
            await env.wait_cycles(1)
    return results


@cocotb.test()
async def monitor_windows_swaps(dut):
    """Windows ended by swaps from both sources at random places, results read
    after every interrupt."""
    env = CdcEnv(dut, max_cycles=800000)
    await env.start()
    rng = np.random.default_rng(env.seed + 21)
    N = env.N

    await env.write("IRQ_ENABLE", cm.IRQ_MONITOR)
    await program_selects(env, rng)
    await env.write("MON_CTRL", 1 | (2 << 8))
    sq.background_traffic(env, rng, 400 * N, amp=(40, 120))

    for round_index in range(length(12, 4)):
        await collect_results(env, 1)
        await env.wait_cycles(int(rng.integers(0, 24)))
        if round_index % 2:
            await sq.load_table(env, sq.random_table(rng, N, amp=1500))
            await env.write("CMD", cm.CMD_SWAP, expect_err=0)
        else:
            await env.commit(beta=int(rng.integers(-(1 << 19), 1 << 19)),
                             gain=int(rng.integers(512, 2048)))
        await sq.wait_no_pending(env)
        if round_index == 5:
            await env.write("MON_CTRL", 1 | (int(rng.integers(0, 4)) << 8))
    await collect_results(env, 2)
    env.adc.stop()
    await env.finish()
    env.cover("window_ended_by_swap", "monitor_result")
    env.check()


@cocotb.test()
async def monitor_settings_writes(dut):
    """MON_SEL and MON_CTRL writes completing in the cycle before, of and
    after a block's multiply cycle, and while EN is low."""
    env = CdcEnv(dut, max_cycles=800000)
    await env.start()
    rng = np.random.default_rng(env.seed + 22)

    await env.write("IRQ_ENABLE", cm.IRQ_MONITOR)
    await program_selects(env, rng)
    await env.write("MON_CTRL", 1 | (1 << 8))
    sq.background_traffic(env, rng, length(3000, 800), pattern="random", amp=(60, 127))

    for _ in range(length(24, 8)):
        await collect_results(env, 1)
        await env.wait_cycles(int(rng.integers(0, 6)))
        m = await sq.next_multiply(env, lead=5)
        complete = m + int(rng.integers(-1, 2))
        index = int(rng.integers(0, cm.MON_SELS))
        word = (int(rng.random() < 0.8) << 8) | int(rng.integers(0, 64))
        # a write without strobes still restarts the window
        strb = 0 if rng.random() < 0.2 else 0xF
        await env.wait_txn(env.write_at(cm.mon_sel_addr(index), word, complete, strb=strb))
    await collect_results(env, 1)

    # a window cut by a MON_CTRL write, then EN low: the results hold
    await env.write("MON_CTRL", 1 | (3 << 8))
    await env.wait_cycles(int(rng.integers(4, 20)))
    await env.write("MON_CTRL", 0 | (3 << 8))
    # a window that was complete before the write still gives its result
    await env.wait_cycles(cm.MON_RESULT_LAG + 2)
    held = await read_result(env)
    await env.wait_cycles(length(200, 50))
    if await read_result(env) != held:
        env.error("monitor results changed while EN was low")
    await env.write("MON_CTRL", 1 | (0 << 8))
    await collect_results(env, 3)
    env.adc.stop()
    await env.finish()
    env.cover("window_ended_by_settings", "monitor_result", "mon_restart_without_strobes")
    env.check()


@cocotb.test()
async def monitor_long_window(dut):
    """The reset window size (2^11 blocks) over continuous traffic."""
    env = CdcEnv(dut, max_cycles=40000)
    await env.start()
    rng = np.random.default_rng(env.seed + 23)
    await program_selects(env, rng)
    await env.write("MON_CTRL", 1 | (cm.MON_T_RESET << 8))
    sq.background_traffic(env, rng, 2 * (1 << cm.MON_T_RESET) + 40, amp=(80, 127))
    await env.adc.wait_idle()
    await env.finish(drain=40)
    status = await env.read("MON_STATUS")
    if status & 0xFFFF != 1:
        env.error(f"MON_STATUS 0x{status:08x}: one window of 2^11 blocks expected")
    await read_result(env)
    env.check()
