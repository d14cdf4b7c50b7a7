# =============================================================================
# test_top_model.py : random traffic bit-exact against the reference model
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import NnqEnv, build_options, compare_taps, length, make_model


def random_skew(rng):
    return (int(rng.integers(0, 32)) << 8) | int(rng.integers(0, 256))


async def write_skews(env, rng):
    for name in ex.SKEW_REGS:
        await env.write(name, random_skew(rng))


async def check_snapshot(env, model_sb, what):
    """Snapshot reads are compared with the model's by the scoreboard, and
    the bank with the model's W(c - 7)."""
    cycle, taps, phase = await env.snapshot()
    compare_taps(env, f"{what} snapshot in cycle {cycle}", model_sb.taps_at(cycle - ex.SNAP_LAG), (taps, phase))
    env.check()


async def random_config(env, rng):
    en_16qam = build_options()[0]
    ctrl = int(rng.integers(0, 128))
    if not en_16qam:
        ctrl &= ~ex.CTRL_FMT
    await env.write("CTRL", ctrl)
    await env.write("INGEST", (int(rng.integers(128, 400)) << 16) | (int(rng.integers(6, 14)) << 8)
                    | int(rng.integers(6, 14)))
    await env.write("STEP", (int(rng.integers(6, 16)) << 16) | (int(rng.integers(8, 13)) << 8)
                    | int(rng.integers(5, 11)))
    await env.write("CR", int(rng.integers(2, 10)))
    pos = [int(p) for p in rng.integers(0, env.P + 2, size=8)]
    await env.write("GRAD_POS0", sum(pos[j] << (8 * j) for j in range(4)))
    await env.write("GRAD_POS1", sum(pos[4 + j] << (8 * j) for j in range(4)))
    await env.commit()


async def run_model_traffic(env, rng, beats):
    """Random traffic with gaps and every kind of change under it."""
    model_sb = env.model_sb
    stream = st.qpsk_beats(rng, beats, env.P, amp=30.0, noise=4.0, angle=0.5, freq=0.002)
    flags = st.gap_pattern(rng, beats, gap_prob=0.1, long_prob=0.005, long_max=150)
    env.adc.play(st.interleave(stream, flags))

    # default loops running
    await env.wait_cycles(length(400, 60))
    await check_snapshot(env, model_sb, "default loops")

    # skew change under traffic
    await write_skews(env, rng)
    await env.commit()
    await env.wait_cycles(200)

    # two commits in quick succession
    await write_skews(env, rng)
    await env.commit()
    await env.wait_cycles(int(rng.integers(5, 100)))
    await write_skews(env, rng)
    await env.commit()
    await env.wait_cycles(200)

    # step change
    await env.write("STEP", (16 << 16) | (11 << 8) | int(rng.integers(4, 11)))
    await env.commit()
    await env.wait_cycles(length(200, 40))

    # tap load under traffic, then snapshots
    await env.load_taps(ex.random_taps(rng, 24), int(rng.integers(0, 2)))
    await env.wait_cycles(int(rng.integers(5, 60)))
    await check_snapshot(env, model_sb, "after load")
    await env.load_taps(ex.random_taps(rng, 24), int(rng.integers(0, 2)),
                        command=ex.CMD_TAP_LOAD | ex.CMD_SNAPSHOT)
    await check_snapshot(env, model_sb, "after combined load")

    # random configurations, each committed under traffic
    for _ in range(length(6, 2)):
        await random_config(env, rng)
        await env.wait_cycles(int(rng.integers(20, 300)))
    await check_snapshot(env, model_sb, "random configurations")
    await env.adc.wait_idle()


@cocotb.test()
async def model_random_traffic(dut):
    """Every output beat, APB read and snapshot equals the model, with skew,
    step, tap-load and configuration changes under traffic."""
    env = NnqEnv(dut, max_cycles=600000)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    await env.start()
    rng = np.random.default_rng(env.seed + 301)
    await run_model_traffic(env, rng, length(4000, 600))
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


@cocotb.test()
async def model_reset_in_traffic(dut):
    """A reset in mid-traffic, with traffic running into and out of it, is
    followed by the same behaviour as a reset from power-up."""
    env = NnqEnv(dut, max_cycles=300000)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    await env.start()
    rng = np.random.default_rng(env.seed + 303)

    beats = length(1500, 300)
    await random_config(env, rng)
    await env.load_taps(ex.random_taps(rng, 24), 1)
    env.adc.play(st.interleave(st.qpsk_beats(rng, beats, env.P, amp=30.0),
                               st.gap_pattern(rng, beats, gap_prob=0.05)))
    await env.wait_cycles(int(rng.integers(100, 300)))
    await env.reset(hold=int(rng.integers(1, 6)))
    await env.wait_cycles(int(rng.integers(100, 300)))
    await check_snapshot(env, sb, "after reset")
    await env.adc.wait_idle()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"
