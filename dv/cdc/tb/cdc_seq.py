# =============================================================================
# cdc_seq.py : register sequences shared by the compensator tests
# =============================================================================

import numpy as np

import cdc_model as cm
import cdc_stim as st
from cdc_env import TbError

# -----------------------------------------------------------------------------
# Coefficient tables
# -----------------------------------------------------------------------------

def random_table(rng, N, amp=2047):
    return rng.integers(-amp - 1, amp + 1, size=(N, 2)).astype(np.int64)


def table_words(table):
    return [cm.coef_word(re, im) for re, im in table]


async def load_table(env, table, start=0, strobes=None):
    """Write the staging set through STG_DATA from bin start, wrapping."""
    await env.write("STG_ADDR", start, expect_err=0)
    for index, word in enumerate(table_words(table)):
        strb = 0xF if strobes is None else strobes[index]
        await env.write("STG_DATA", word, strb=strb, expect_err=0)


async def read_active(env, start=0, count=None):
    """Read count words of the active set from bin start through ACT_DATA."""
    count = env.N if count is None else count
    await env.write("ACT_ADDR", start, expect_err=0)
    words = []
    for _ in range(count):
        words.append(await env.read("ACT_DATA", expect_err=0))
    return words


# -----------------------------------------------------------------------------
# Placement against the block stream
# -----------------------------------------------------------------------------

async def quiet_apb(env):
    while env.apb.busy():
        await env.wait_cycles(1)


async def next_multiply(env, lead=4, limit=5000):
    """Env cycle of the next block multiply at least lead cycles ahead."""
    deadline = env.cycle + limit
    while env.cycle < deadline:
        now = env.model_cycle()
        ahead = [m for m in env.model.multiply_cycles() if m >= now + lead]
        if ahead:
            return env.env_cycle(ahead[0])
        await env.wait_cycles(1)
    raise TbError(f"cycle {env.cycle}: no block reached the multiply within {limit} cycles")


async def wait_model(env, test, what, limit=20000):
    deadline = env.cycle + limit
    while not test():
        if env.cycle > deadline:
            raise TbError(f"cycle {env.cycle}: {what} did not happen within {limit} cycles")
        await env.wait_cycles(1)


async def wait_swap(env, limit=20000):
    before = env.model.swap_count
    await wait_model(env, lambda: env.model.swap_count != before, "swap", limit)


async def wait_engine_idle(env, limit=20000):
    await wait_model(env, lambda: not env.model.busy, "end of the engine run", limit)


async def wait_no_pending(env, limit=20000):
    await wait_model(env, lambda: not env.model.pending and not env.model.busy,
                     "swap of the pending set", limit)


def background_traffic(env, rng, beats, pattern="continuous", amp=(30, 90)):
    """Queue input beats with the named valid pattern."""
    count = 2 * (beats // 2)
    data = st.random_beats(rng, count, env.S, amp=list(amp))
    flags = {
        "continuous": lambda: st.continuous(count),
        "one_clock": lambda: st.one_clock_gaps(count),
        "halves": lambda: st.gaps_between_halves(rng, count),
        "random": lambda: st.random_gaps(rng, count, long_max=60),
    }[pattern]()
    env.adc.play(st.interleave(data, flags))
