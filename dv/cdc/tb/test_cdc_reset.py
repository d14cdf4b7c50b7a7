# =============================================================================
# test_cdc_reset.py : resets in mid-traffic and the first transfer after reset
# =============================================================================

import numpy as np

import cocotb

import cdc_model as cm
import cdc_seq as sq
import cdc_stim as st
from cdc_env import ApbTxn, CdcEnv, length


async def check_reset_state(env, skip):
    """Reset values, but for those that the transfer across the release changed."""
    values = {"STATUS": 0, "GAIN": 1024, "MON_CTRL": cm.MON_T_RESET << 8}
    for name in ("BETA", "STG_ADDR", "ACT_ADDR", "MON_STATUS", "MON_X_LO", "SAT_X", "SAT_Y",
                 "IRQ_STATUS", "IRQ_ENABLE"):
        values[name] = 0
    for name, value in values.items():
        if cm.ADDR[name] == skip.addr or (skip.write and name == "STATUS"):
            await env.read(name)
        else:
            await env.read(name, expect=value)


def random_transfer(rng, commit=True):
    if rng.random() < 0.5:
        return ApbTxn(cm.ADDR["STATUS"], False)
    names = ("BETA", "GAIN", "IRQ_ENABLE", "CMD") if commit else ("BETA", "GAIN", "IRQ_ENABLE")
    name = names[int(rng.integers(0, len(names)))]
    data = cm.CMD_COMMIT if name == "CMD" else int(rng.integers(0, 1 << 11))
    return ApbTxn(cm.ADDR[name], True, data)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets with blocks in the pipeline, the engine running or a swap
    pending, a window open and a transfer in flight; the block then behaves
    as after power-up."""
    env = CdcEnv(dut, max_cycles=600000)
    await env.start()
    rng = np.random.default_rng(env.seed + 51)
    N = env.N
    states = ("busy", "pending", "pipeline", "window", "half")

    for round_index in range(length(10, 5)):
        state = states[round_index % len(states)]
        await env.write("IRQ_ENABLE", 0xF)
        await env.write("MON_CTRL", 1 | (2 << 8))
        await env.write(cm.mon_sel_addr(1), 0x100)
        sq.background_traffic(env, rng, 20 * N, pattern="random", amp=(40, 127))
        await env.wait_cycles(int(rng.integers(env.D, 3 * env.D)))
        if state == "busy":
            await env.commit(beta=int(rng.integers(0, 1 << 20)))
        if state == "pending":
            env.adc.stop()
            await env.commit(beta=int(rng.integers(0, 1 << 20)))
            await sq.wait_engine_idle(env)
        if state == "half":
            env.adc.stop()
            await env.wait_cycles(env.D + 4)
            count = 2 if env.model.have_a else 1
            env.adc.play(st.random_beats(rng, count, env.S) + [None] * (4 * env.D))
        await env.wait_cycles(int(rng.integers(1, 8)))
        crossing = env.apb.start(random_transfer(rng, commit=state not in ("busy", "pending")))
        await env.reset_in(env.cycle + int(rng.integers(1, 4)), hold=int(rng.integers(1, 6)))
        await check_reset_state(env, crossing)
        env.adc.stop()
        sq.background_traffic(env, rng, 6 * N, pattern="random")
        await env.finish()
    env.cover("reset_busy", "reset_pending", "reset_held_a", "reset_blocks_in_flight")
    env.check()


@cocotb.test()
async def reset_first_transfer(dut):
    """A write and a read pending across the release complete in the first
    cycle out of reset, or one cycle later for the read, with input beats
    accepted from the first cycle."""
    env = CdcEnv(dut, max_cycles=100000)
    rng = np.random.default_rng(env.seed + 52)
    await env.start(first=ApbTxn(cm.ADDR["BETA"], True, 0x12345))
    await env.read("BETA", expect=0x12345)
    await env.reset(first=ApbTxn(cm.ADDR["STATUS"], False))
    await env.read("BETA", expect=0)

    # a commit in the first cycle, with input beats through the release
    env.adc.play(st.random_beats(rng, 2 * length(60, 20), env.S, amp=[40, 127]))
    await env.reset(first=ApbTxn(cm.ADDR["CMD"], True, cm.CMD_COMMIT))
    await env.read("STATUS", expect=1)
    await env.finish()
    await env.reset(first=ApbTxn(cm.ADDR["MON_X_LO"] + 2, False))
    await env.reset(first=ApbTxn(cm.ADDR["CMD"], True, cm.CMD_COMMIT | cm.CMD_SWAP))
    await env.finish(drain=4)
    env.cover("read_first_cycle", "write_first_cycle")
    env.check()
