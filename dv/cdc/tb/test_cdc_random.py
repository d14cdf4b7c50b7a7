# =============================================================================
# test_cdc_random.py : random traffic and register traffic against the model
# =============================================================================

import numpy as np

import cocotb

import cdc_model as cm
import cdc_seq as sq
import cdc_stim as st
from cdc_env import CdcEnv, length


def random_word(rng):
    return int(rng.integers(0, 1 << 32))


async def timed_swap(env, rng, lead=5):
    """Software swap request timed to complete just before an even half or in its cycle.

    Untimed requests at N = 256 mostly become pending in a gap, so the even
    place is aimed at directly.
    """
    await sq.quiet_apb(env)
    if env.model.busy or env.model.pending:
        await env.write("CMD", cm.CMD_SWAP)
        return
    for _ in range(8 * env.N):
        now = env.model_cycle()
        ahead = [m for m in env.model.multiply_cycles() if m >= now + lead]
        if ahead:
            place = int(rng.integers(0, 2))
            await env.wait_txn(env.write_at("CMD", cm.CMD_SWAP, env.env_cycle(ahead[0]) - 1 + place))
            return
        await env.wait_cycles(1)
    await env.write("CMD", cm.CMD_SWAP)


async def random_operation(env, rng):
    """One register access or short sequence, drawn with fixed weights."""
    N = env.N
    draw = rng.random()
    if draw < 0.10:
        await env.write("BETA", random_word(rng), strb=int(rng.integers(1, 16)))
        await env.write("CMD", cm.CMD_COMMIT)
    elif draw < 0.20:
        await env.write("STG_ADDR", int(rng.integers(0, N)))
        for _ in range(int(rng.integers(1, 6))):
            await env.write("STG_DATA", random_word(rng), strb=int(rng.integers(1, 16)))
    elif draw < 0.25:
        await env.write("CMD", cm.CMD_SWAP)
    elif draw < 0.28:
        await timed_swap(env, rng)
    elif draw < 0.30:
        await env.write("CMD", random_word(rng), strb=int(rng.integers(0, 16)))
    elif draw < 0.45:
        await env.read(int(rng.integers(0, 0x30)) * 4)
    elif draw < 0.50:
        await env.read(cm.mon_sel_addr(int(rng.integers(0, cm.MON_SELS))))
    elif draw < 0.58:
        for _ in range(int(rng.integers(1, 5))):
            await env.read("ACT_DATA")
    elif draw < 0.62:
        await env.write("ACT_ADDR", random_word(rng))
    elif draw < 0.67:
        await env.write("GAIN", int(rng.integers(0, 1 << 11)))
    elif draw < 0.72:
        await env.write("MON_CTRL", int(rng.random() < 0.8) | (int(rng.integers(0, 4)) << 8),
                        strb=int(rng.integers(0, 16)) | 2)
    elif draw < 0.76:
        index = int(rng.integers(0, cm.MON_SELS))
        await env.write(cm.mon_sel_addr(index), random_word(rng), strb=int(rng.integers(0, 16)))
    elif draw < 0.82:
        await env.write("IRQ_STATUS", random_word(rng), strb=int(rng.integers(0, 16)))
    elif draw < 0.85:
        await env.write("IRQ_ENABLE", random_word(rng))
    elif draw < 0.88:
        await env.write("SAT_X" if rng.random() < 0.5 else "SAT_Y", random_word(rng),
                        strb=int(rng.integers(0, 16)))
    elif draw < 0.91:
        addr = int(rng.integers(0, 1 << 12))
        if rng.random() < 0.5:
            await env.read(addr)
        else:
            await env.write(addr | int(rng.integers(1, 4)), random_word(rng))
    else:
        await env.wait_cycles(int(rng.integers(1, 3 * N)))


async def random_run(env, rng, operations, beats):
    flags = st.random_gaps(rng, beats, gap_prob=0.2, long_prob=0.01, long_max=4 * env.N)
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[20, 60, 127]), flags))
    await env.write("MON_CTRL", 1 | (1 << 8))
    await env.write(cm.mon_sel_addr(0), 0x100)
    await env.write(cm.mon_sel_addr(9), 0x101)
    for _ in range(operations):
        await random_operation(env, rng)
    env.adc.stop()
    await env.finish()
    await sq.wait_model(env, lambda: not env.model.busy, "end of the engine run")
    await env.finish()


@cocotb.test()
async def random_mix(dut):
    """Random input gaps and random register traffic, every cycle against the model."""
    env = CdcEnv(dut, max_cycles=2000000)
    await env.start()
    rng = np.random.default_rng(env.seed + 41)
    await random_run(env, rng, length(600, 150), 2 * length(1500, 300))
    env.log.info(f"checked {env.checker.beats} output beats, {env.checker.reads} reads, "
                 f"{env.checker.writes} writes; cover {dict(env.model.cover)}")
    env.cover("swap_place_even", "swap_place_odd", "swap_place_idle", "monitor_result",
              "refused_stage_busy", "refused_swap_busy", "stage_write", "sat_x", "sat_y")
    env.check()
