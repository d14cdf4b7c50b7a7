# =============================================================================
# test_top_random_init.py : model comparison from a random initial state
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import NnqEnv, length, make_model
from test_top_model import check_snapshot, random_config


@cocotb.test()
async def random_init_model(dut):
    """Started with every state bit random, the block leaves reset with its
    outputs quiet and then matches the model bit for bit."""
    env = NnqEnv(dut, max_cycles=200000)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    await env.start()
    rng = np.random.default_rng(env.seed + 401)

    beats = length(800, 200)
    env.adc.play(st.interleave(st.qpsk_beats(rng, beats, env.P, amp=30.0, noise=4.0),
                               st.gap_pattern(rng, beats, gap_prob=0.1)))
    await env.wait_cycles(length(300, 80))
    await check_snapshot(env, sb, "from random state")
    await random_config(env, rng)
    await env.adc.wait_idle()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


@cocotb.test()
async def random_init_frozen(dut):
    """The same start, checked against the independent convolution."""
    env = NnqEnv(dut, max_cycles=100000)
    ref = ex.ButterflyRef(env.P, env.G)
    sb = env.attach_ref(ref)
    await env.start()
    rng = np.random.default_rng(env.seed + 403)

    await env.write("CTRL", ex.CTRL_FREEZE | ex.CTRL_CR_BYPASS)
    await env.commit()
    beats = length(400, 100)
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[30, 127]),
                               st.gap_pattern(rng, beats, gap_prob=0.1)))
    await env.finish()
    assert sb.beats == beats, f"{sb.beats} of {beats} beats checked"
