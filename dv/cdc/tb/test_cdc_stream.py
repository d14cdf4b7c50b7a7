# =============================================================================
# test_cdc_stream.py : continuous traffic, input gaps and latency
# =============================================================================

import numpy as np

import cocotb

import cdc_model as cm
import cdc_seq as sq
import cdc_stim as st
from cdc_env import CdcEnv, length


def check_latency(env, blocks):
    seen = dict(env.valid_check.latencies)
    env.log.info(f"latency (clocks: blocks) {seen}, D = {env.D}")
    if set(seen) != {env.D}:
        env.error(f"latency not constant at {env.D}: {seen}")
    if sum(seen.values()) != blocks:
        env.error(f"{sum(seen.values())} blocks left the block, {blocks} expected")


async def check_counters(env, saturating=False):
    """SAT_X, SAT_Y and IRQ_STATUS against the model, once the traffic has drained."""
    model = env.model
    counts = (model.sat_x, model.sat_y)
    await env.read("SAT_X", expect=counts[0], expect_err=0)
    await env.read("SAT_Y", expect=counts[1], expect_err=0)
    await env.read("IRQ_STATUS", expect=model.irq_status, expect_err=0)
    env.log.info(f"saturation counters X {counts[0]} Y {counts[1]}")
    if saturating and not (counts[0] and counts[1] and model.irq_status & cm.IRQ_SAT):
        env.error(f"stimulus missed: saturation counts X {counts[0]} Y {counts[1]}")


async def start(env):
    await env.start()
    for name in ("SAT_X", "SAT_Y", "IRQ_STATUS"):
        await env.read(name, expect=0, expect_err=0)


async def play_and_check(env, beats, flags):
    env.adc.play(st.interleave(beats, flags))
    await env.finish()
    blocks = len(beats) // 2
    if env.checker.beats != 2 * blocks:
        env.error(f"{env.checker.beats} output beats compared, {2 * blocks} expected")
    return blocks


@cocotb.test()
async def stream_continuous(dut):
    """A continuous input gives a valid output every clock, bit-exact."""
    env = CdcEnv(dut)
    await start(env)
    rng = np.random.default_rng(env.seed + 1)
    # a dispersive set with gain, so that outputs saturate
    await env.commit(beta=int(rng.integers(0, 1 << 20)), gain=1900)
    await env.wait_cycles(env.N + 10)
    count = 2 * length(200, 16)
    beats = st.random_beats(rng, count, env.S, amp=[20, 60, 127])

    runs = []
    env.observers.append(lambda cycle, lanes, pins, out, txn: runs.append((cycle, out.valid)))
    blocks = await play_and_check(env, beats, st.continuous(count))
    check_latency(env, blocks)
    await check_counters(env, saturating=True)

    valid_cycles = [cycle for cycle, valid in runs if valid]
    span = valid_cycles[-1] - valid_cycles[0] + 1
    env.log.info(f"throughput: {len(valid_cycles)} output beats in {span} clocks")
    if span != len(valid_cycles):
        env.error(f"output not continuous: {len(valid_cycles)} beats over {span} clocks")
    env.cover("sat_x", "sat_y")
    env.check()


@cocotb.test()
async def stream_gaps(dut):
    """Gaps of one clock, between halves A and B, long and random."""
    env = CdcEnv(dut)
    await start(env)
    rng = np.random.default_rng(env.seed + 2)
    count = 2 * length(60, 8)
    total = 0
    patterns = (
        ("one-clock gaps", st.one_clock_gaps(count)),
        ("gaps between A and B", st.gaps_between_halves(rng, count)),
        ("long gaps", st.long_gaps(rng, count, every=5, shortest=20, longest=length(300, 60))),
        ("random gaps", st.random_gaps(rng, count, long_max=length(200, 40))),
    )
    for name, flags in patterns:
        env.log.info(f"pattern: {name}")
        beats = st.random_beats(rng, count, env.S, amp=[30, 127])
        env.checker.beats = 0
        total += await play_and_check(env, beats, flags)
        await check_counters(env)
    check_latency(env, total)
    env.check()


@cocotb.test()
async def stream_odd_beat_held(dut):
    """An A beat waits for its B beat across a long gap, and a lone A beat at
    the end of traffic gives no output."""
    env = CdcEnv(dut)
    await start(env)
    rng = np.random.default_rng(env.seed + 3)
    beats = st.random_beats(rng, 7, env.S)
    flags = [True, True, True] + [False] * length(500, 100) + [True] * 3 + [False] * 3 + [True]
    env.adc.play(st.interleave(beats, flags))
    await env.finish(drain=length(400, 100))
    if env.checker.beats != 6:
        env.error(f"{env.checker.beats} output beats, 6 expected from three blocks")
    check_latency(env, 3)
    await check_counters(env)
    env.check()


@cocotb.test()
async def stream_limits(dut):
    """Full-scale and constant inputs through a table of extreme
    coefficients, so the multiply, the inverse stages and the output
    saturate."""
    env = CdcEnv(dut)
    await start(env)
    rng = np.random.default_rng(env.seed + 4)
    N, S = env.N, env.S
    table = rng.choice([-2048, 2047], size=(N, 2)).astype(np.int64)
    await sq.load_table(env, table)
    await env.write("CMD", cm.CMD_SWAP, expect_err=0)

    beats = []
    for index in range(2 * length(40, 10)):
        if index % 4 < 2:
            level = rng.choice([-128, 127], size=(4, 1))
            beats.append(np.repeat(level, S, axis=1).astype(np.int64))
        else:
            beats.append(rng.choice([-128, 127], size=(4, S)).astype(np.int64))
    await play_and_check(env, beats, st.continuous(len(beats)))
    await check_counters(env, saturating=True)
    env.cover("multiply_saturation", "sat_x", "sat_y")
    env.check()
