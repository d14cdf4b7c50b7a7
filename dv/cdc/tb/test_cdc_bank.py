# =============================================================================
# test_cdc_bank.py : commits, swaps, refusals and software table access
# =============================================================================

import numpy as np

import cocotb

import cdc_math
import cdc_model as cm
import cdc_seq as sq
from cdc_env import CdcEnv, length


def random_beta(rng):
    return int(rng.integers(-(1 << 19), 1 << 19))


async def stop_traffic(env):
    env.adc.stop()
    await env.wait_cycles(env.D + 4)


def expect_table(env, words, table, what):
    want = sq.table_words(table)
    bad = [k for k in range(len(want)) if words[k] != want[k]]
    if bad:
        k = bad[0]
        env.error(f"{what}: {len(bad)} words differ, bin {k} read 0x{words[k]:08x} "
                  f"expected 0x{want[k]:08x}")


# -----------------------------------------------------------------------------
# Commits in every engine state
# -----------------------------------------------------------------------------

@cocotb.test()
async def bank_commit_states(dut):
    """A second commit in every state of the engine, with traffic running."""
    env = CdcEnv(dut, max_cycles=400000)
    await env.start()
    rng = np.random.default_rng(env.seed + 11)
    N = env.N

    async def second_commit(offset_of):
        await sq.quiet_apb(env)
        await env.write("BETA", random_beta(rng) & 0xFFFFF)
        first = await env.commit()
        await env.write("BETA", random_beta(rng) & 0xFFFFF)
        target = first.cycle + await offset_of(first.cycle)
        await env.wait_txn(env.write_at("CMD", cm.CMD_COMMIT, target))
        # the run keeps the gain of its commit
        await env.write("GAIN", int(rng.integers(512, 2048)))
        await sq.wait_no_pending(env)

    def fixed(offset):
        async def inner(x):
            return offset
        return inner

    sq.background_traffic(env, rng, 60 * N + 4000)

    # idle, before the first write, writing, the last two writes
    await env.write("BETA", random_beta(rng) & 0xFFFFF)
    await env.commit()
    await sq.wait_no_pending(env)
    for offset in (4, 7, 8, 8 + N // 2, N + 6, N + 7):
        await second_commit(fixed(offset))

    # in the swap's cycle: the first even half once the run has ended
    async def swap_cycle(x):
        await env.wait_until(x + N)
        m = await sq.next_multiply(env, lead=3)
        while m < x + N + 8:
            await env.wait_cycles(1)
            m = await sq.next_multiply(env, lead=3)
        return m - x

    await second_commit(swap_cycle)

    # while a swap waits in an input gap
    await stop_traffic(env)
    await env.write("BETA", random_beta(rng) & 0xFFFFF)
    first = await env.commit()
    await env.wait_until(first.cycle + N + 8 + length(40, 10))
    await env.read("STATUS")
    await env.write("BETA", random_beta(rng) & 0xFFFFF)
    await env.commit()
    sq.background_traffic(env, rng, 4 * N)
    await sq.wait_no_pending(env)
    await env.finish()
    env.cover("commit_idle", "commit_before_write", "commit_writing", "commit_last_write",
              "commit_pending", "commit_in_swap_cycle", "swap_cancelled")
    env.check()


# -----------------------------------------------------------------------------
# Swaps at every place in a block
# -----------------------------------------------------------------------------

@cocotb.test()
async def bank_swap_places(dut):
    """Software and engine swaps with the even half, in an odd half's cycle,
    in an idle cycle and in a long gap, bit-exact."""
    env = CdcEnv(dut, max_cycles=600000)
    await env.start()
    rng = np.random.default_rng(env.seed + 12)
    N = env.N

    async def software_swap(place):
        await sq.load_table(env, sq.random_table(rng, N, amp=900))
        m = await sq.next_multiply(env, lead=5)
        if place == "odd":
            m += 1
        elif place == "idle":
            m += 2
        await env.wait_txn(env.write_at("CMD", cm.CMD_SWAP, m - 1))
        await sq.wait_no_pending(env)

    async def engine_swap(place, period):
        await sq.quiet_apb(env)
        await env.write("BETA", random_beta(rng) & 0xFFFFF)
        m0 = await sq.next_multiply(env, lead=3)
        shift = {"even": 0, "odd": 1, "idle": 2}[place]
        steps = (N + 8 + 4) // period + 1
        pending_from = m0 + steps * period + shift
        await env.wait_txn(env.write_at("CMD", cm.CMD_COMMIT, pending_from - N - 8))
        await sq.wait_no_pending(env)

    # continuous traffic: even and odd places
    sq.background_traffic(env, rng, 40 * N + 2000)
    for place in ("even", "odd"):
        for _ in range(2):
            await software_swap(place)
            await engine_swap(place, 2)
    await stop_traffic(env)

    # one-clock gaps: idle places
    sq.background_traffic(env, rng, 40 * N + 2000, pattern="one_clock")
    for _ in range(2):
        await software_swap("idle")
        await engine_swap("idle", 4)
    await stop_traffic(env)

    # long gap, both sources
    for source in ("software", "engine"):
        if source == "software":
            await sq.load_table(env, sq.random_table(rng, N, amp=900))
            await env.write("CMD", cm.CMD_SWAP, expect_err=0)
        else:
            await env.write("BETA", random_beta(rng) & 0xFFFFF)
            await env.commit()
            await sq.wait_engine_idle(env)
        await env.wait_cycles(length(300, 60))
        status = await env.read("STATUS")
        if not status & 2:
            env.error(f"STATUS 0x{status:08x}: PENDING low while the swap waits in a gap")
        sq.background_traffic(env, rng, 16)
        await sq.wait_no_pending(env)
        await env.finish()

    env.cover("swap_place_even", "swap_place_odd", "swap_place_idle", "swap_in_gap")
    env.check()


# -----------------------------------------------------------------------------
# Refused staging writes and swap requests
# -----------------------------------------------------------------------------

@cocotb.test()
async def bank_refusals(dut):
    """STG_DATA and CMD.SWAP are refused while the engine runs and while a
    swap is pending, also during an input gap, and change nothing."""
    env = CdcEnv(dut, max_cycles=400000)
    await env.start()
    rng = np.random.default_rng(env.seed + 13)
    N = env.N

    async def refused(stg_addr):
        for _ in range(3):
            await env.write("STG_DATA", int(rng.integers(0, 1 << 32)), expect_err=1)
        await env.write("CMD", cm.CMD_SWAP, expect_err=1)
        await env.read("STG_ADDR", expect=stg_addr)

    # engine running, traffic on
    sq.background_traffic(env, rng, 8 * N)
    await env.write("STG_ADDR", 3)
    beta = random_beta(rng)
    await env.commit(beta=beta)
    await refused(3)
    await sq.wait_no_pending(env)
    await stop_traffic(env)

    # engine swap pending during a gap
    beta = random_beta(rng)
    gain = int(rng.integers(256, 2048))
    await env.commit(beta=beta, gain=gain)
    await sq.wait_engine_idle(env)
    await env.wait_cycles(5)
    await refused(3)
    await env.write("CMD", cm.CMD_COMMIT | cm.CMD_SWAP, expect_err=1)
    await env.wait_cycles(length(100, 20))
    await refused(3)
    sq.background_traffic(env, rng, 8)
    await sq.wait_no_pending(env)
    expected = cdc_math.coefficients(cm.sext(beta & 0xFFFFF, 20), gain, N)
    expect_table(env, await sq.read_active(env), expected, "active set after a refused load")
    await env.finish()

    # software swap pending during a gap
    table = sq.random_table(rng, N)
    await sq.load_table(env, table)
    await env.write("STG_ADDR", 5)
    await env.write("CMD", cm.CMD_SWAP, expect_err=0)
    await refused(5)
    sq.background_traffic(env, rng, 8)
    await sq.wait_no_pending(env)
    expect_table(env, await sq.read_active(env), table, "active set after a refused load")
    await env.finish()
    env.cover("refused_stage_busy", "refused_swap_busy", "refused_stage_pending_gap",
              "refused_swap_pending_gap", "refused_cmd_both")
    env.check()


# -----------------------------------------------------------------------------
# Software table load and active readback
# -----------------------------------------------------------------------------

@cocotb.test()
async def bank_software_load(dut):
    """Every word of the staging set written with strobes, swapped in and
    read back, and a read in the swap's cycle that returns the old word."""
    env = CdcEnv(dut, max_cycles=400000)
    await env.start()
    rng = np.random.default_rng(env.seed + 14)
    N = env.N

    # reset contents
    expect_table(env, await sq.read_active(env), cdc_math.reset_coefficients(N), "reset set")

    # full words from a random start, then random strobes over them
    table = sq.random_table(rng, N)
    start = int(rng.integers(0, N))
    order = [(start + i) % N for i in range(N)]
    await sq.load_table(env, table[order], start=start)
    await env.read("STG_ADDR", expect=start)
    words = sq.table_words(table)
    strobes = [int(rng.integers(0, 16)) | 1 << int(rng.integers(0, 4)) for _ in range(N)]
    await env.write("STG_ADDR", 0)
    for k in range(N):
        data = int(rng.integers(0, 1 << 32))
        await env.write("STG_DATA", data, strb=strobes[k], expect_err=0)
        words[k] = cm.merge_strobe(words[k], data, strobes[k])
    table = np.array([cm.coef_fields(word) for word in words], dtype=np.int64)
    await env.read("STG_ADDR", expect=0)

    sq.background_traffic(env, rng, 6 * N)
    await env.write("CMD", cm.CMD_SWAP, expect_err=0)
    await sq.wait_no_pending(env)
    expect_table(env, await sq.read_active(env), table, "software table")
    await env.read("ACT_ADDR", expect=0)
    part = await sq.read_active(env, start=N - 3, count=6)
    want = [sq.table_words(table)[(N - 3 + i) % N] for i in range(6)]
    if part != want:
        env.error(f"ACT_DATA reads across the wrap: {part}, expected {want}")

    # a read whose data are taken in the swap's cycle gives the old word
    old = table
    table = sq.random_table(rng, N)
    await sq.load_table(env, table)
    env.adc.stop()
    sq.background_traffic(env, rng, 200)
    bin_k = int(rng.integers(0, N - 1))
    await env.write("ACT_ADDR", bin_k)
    # the request lands in an odd half's cycle, so the swap is two cycles
    # later and the read can take its data in that cycle
    m = await sq.next_multiply(env, lead=6)
    while m + 2 not in [env.env_cycle(c) for c in env.model.multiply_cycles()]:
        await env.wait_cycles(1)
        m = await sq.next_multiply(env, lead=6)
    m += 2
    await env.wait_txn(env.write_at("CMD", cm.CMD_SWAP, m - 2))
    txn = await env.wait_txn(env.read_at("ACT_DATA", m))
    if txn.rdata != sq.table_words(old)[bin_k]:
        env.error(f"ACT_DATA taken in the swap's cycle gave 0x{txn.rdata:08x}, "
                  f"old word 0x{sq.table_words(old)[bin_k]:08x}")
    after = await env.read("ACT_DATA")
    if after != sq.table_words(table)[bin_k + 1]:
        env.error(f"ACT_DATA after the swap gave 0x{after:08x}, "
                  f"new word 0x{sq.table_words(table)[bin_k + 1]:08x}")
    await env.finish()
    env.cover("stage_write", "act_read_at_swap")
    env.check()
