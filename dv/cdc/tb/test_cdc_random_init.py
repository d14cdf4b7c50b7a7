# =============================================================================
# test_cdc_random_init.py : model comparison from a random initial state
# =============================================================================

import numpy as np

import cocotb

from cdc_env import CdcEnv, length
from test_cdc_random import random_run


@cocotb.test()
async def random_init_mix(dut):
    """Started with every state bit random, the block leaves reset with its
    outputs quiet and then matches the model cycle by cycle."""
    env = CdcEnv(dut, max_cycles=1000000)
    await env.start()
    rng = np.random.default_rng(env.seed + 61)
    await random_run(env, rng, length(200, 60), 2 * length(400, 100))
    env.check()
