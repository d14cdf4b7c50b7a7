# =============================================================================
# test_top_frozen.py : frozen taps against an independent convolution
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import NnqEnv, compare_taps, length

FROZEN_CTRL = ex.CTRL_FREEZE | ex.CTRL_CR_BYPASS


# Window 2^7, LOCK_COUNT 3, timeout 64, AUTO_EN off, so no recovery
# replaces the loaded taps
SUP_CTRL_QUIET = (64 << 16) | (3 << 8) | 0x07


async def frozen_setup(env):
    await env.write("CTRL", FROZEN_CTRL)
    await env.write("INGEST", (256 << 16) | (12 << 8) | 10)
    await env.write("SUP_CTRL", SUP_CTRL_QUIET)
    await env.commit()


async def check_snapshot(env, ref, what):
    cycle, taps, phase = await env.snapshot()
    compare_taps(env, f"{what} snapshot in cycle {cycle}", ref.taps_at(cycle - ex.SNAP_LAG), (taps, phase))
    env.check()


@cocotb.test()
async def frozen_random_taps(dut):
    """Every soft output equals sat_8(sat_10(rnd(conv, 7))) of the ADC samples
    delayed by 2, with taps loaded at rest and under traffic."""
    env = NnqEnv(dut, max_cycles=400000)
    ref = ex.ButterflyRef(env.P, env.G)
    sb = env.attach_ref(ref)
    await env.start()
    rng = np.random.default_rng(env.seed + 101)
    beats = length(3000, 200)
    sent = 0

    # taps loaded at rest
    await frozen_setup(env)
    await env.load_taps(ex.random_taps(rng, 40), 1)
    await check_snapshot(env, ref, "loaded at rest")

    # random samples with gaps, moderate and full range
    flags = st.gap_pattern(rng, beats, gap_prob=0.1, long_prob=0.005, long_max=100)
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[8, 24, 48, 127]), flags))
    sent += beats

    # a full-range tap set and a phase change under traffic
    await env.wait_cycles(int(rng.integers(50, 200)))
    await env.load_taps(rng.integers(-512, 512, size=(4, ex.NUM_TAPS, 2)), 0)
    await check_snapshot(env, ref, "full range under traffic")
    await env.wait_cycles(int(rng.integers(20, 100)))
    await env.load_taps(ex.random_taps(rng, 16), 1)
    await check_snapshot(env, ref, "small taps under traffic")
    await env.adc.wait_idle()

    # a load in the same write as a snapshot takes the taps before the load
    await env.wait_cycles(20)
    before = ref.taps_at(env.cycle)
    await env.load_taps(ex.random_taps(rng, 30), 0, command=ex.CMD_TAP_LOAD | ex.CMD_SNAPSHOT)
    _, snap_taps, snap_phase = await env.snapshot_read()
    compare_taps(env, "snapshot in the write of a load", before, (snap_taps, snap_phase))
    await check_snapshot(env, ref, "after the combined command")

    # short bursts over the load boundary
    flags = st.gap_pattern(rng, beats // 4, gap_prob=0.3, long_prob=0.02, long_max=30)
    env.adc.play(st.interleave(st.random_beats(rng, beats // 4, env.S, amp=[24, 127]), flags))
    sent += beats // 4
    await env.wait_cycles(int(rng.integers(30, 90)))
    await env.load_taps(ex.random_taps(rng, 40), 1)
    await env.finish()
    assert sb.beats == sent, f"{sb.beats} of {sent} beats checked"


@cocotb.test()
async def frozen_reset_taps(dut):
    """With no load, the center-spike taps and d = 0 pass X and Y through at gain 2."""
    env = NnqEnv(dut, max_cycles=100000)
    ref = ex.ButterflyRef(env.P, env.G)
    sb = env.attach_ref(ref)
    await env.start()
    rng = np.random.default_rng(env.seed + 103)
    beats = length(600, 60)

    await frozen_setup(env)
    await check_snapshot(env, ref, "after reset")
    flags = st.gap_pattern(rng, beats, gap_prob=0.2, long_prob=0.01, long_max=60)
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[40, 127]), flags))
    await env.finish()
    assert sb.beats == beats, f"{sb.beats} of {beats} beats checked"
