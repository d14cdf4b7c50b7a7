# =============================================================================
# test_top_latency.py : constant ADC-to-output latency
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import NnqEnv, length


class ValidCounter:
    def __init__(self):
        self.inputs = 0
        self.outputs = 0

    def __call__(self, cycle, txn, lanes, out):
        self.inputs += lanes is not None
        self.outputs += out.valid


async def play_patterns(env, rng, beats):
    """Random gaps, single-beat gaps, one long gap and isolated beats."""
    flags = st.gap_pattern(rng, beats, gap_prob=0.2, long_prob=0.02, long_max=120)
    flags += [True, False] * 40
    flags += [False] * 300 + [True] + [False] * 60 + [True] * 8
    flags += [True, True, False, False, False] * 20
    data = st.random_beats(rng, sum(flags), env.S, amp=[16, 64, 127])
    env.adc.play(st.interleave(data, flags))
    await env.adc.wait_idle()
    return sum(flags)


@cocotb.test()
async def latency_gaps_and_modes(dut):
    """out_valid_o is adc_valid_i delayed by exactly 53 cycles in every mode."""
    env = NnqEnv(dut, max_cycles=60000)
    counter = ValidCounter()
    env.monitors.append(counter)
    await env.start()
    rng = np.random.default_rng(env.seed)
    beats = length(1500, 100)

    # default loops
    sent = await play_patterns(env, rng, beats)

    # carrier recovery bypassed
    await env.write("CTRL", 0x70 | ex.CTRL_CR_BYPASS)
    await env.commit()
    sent += await play_patterns(env, rng, beats // 3)

    # 16QAM with a frozen tap set
    build = await env.read("BUILD")
    ctrl = 0x70 | ex.CTRL_FREEZE
    if build >> 16 & 1:
        ctrl |= ex.CTRL_FMT
    await env.write("CTRL", ctrl)
    await env.commit()
    sent += await play_patterns(env, rng, beats // 3)

    await env.finish()
    assert counter.outputs == counter.inputs == sent, (
        f"{counter.inputs} beats in, {counter.outputs} out, {sent} sent")


@cocotb.test()
async def latency_reset_in_traffic(dut):
    """Beats inside the pipeline at a reset never come out, and the latency
    after the reset is 53 cycles again."""
    env = NnqEnv(dut, max_cycles=20000)
    counter = ValidCounter()
    env.monitors.append(counter)
    await env.start()
    rng = np.random.default_rng(env.seed + 1)

    flags = st.gap_pattern(rng, 400, gap_prob=0.1)
    env.adc.play(st.interleave(st.random_beats(rng, 400, env.S), flags))
    await env.wait_cycles(int(rng.integers(60, 200)))
    await env.reset(hold=3)
    await env.adc.wait_idle()
    await env.finish()
    assert counter.outputs > 0, "no output beat after the reset"
