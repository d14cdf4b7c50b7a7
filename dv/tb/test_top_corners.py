# =============================================================================
# test_top_corners.py : channel and operating corner cases under the supervisor
# =============================================================================

import cocotb

import nnq_channel_stim as cs
from nnq_env import TbError, seed
from test_top_targets import case_name, finish, run_scenario

CASES = {
    "coupling45": lambda P, factory: cs.coupling_scenario(P, seed()),
    "dgd05": lambda P, factory: cs.dgd_scenario(P, seed()),
    "dropout": lambda P, factory: cs.dropout_scenario(P, seed(), factory),
    "dead": lambda P, factory: cs.dead_scenario(P, seed(), factory),
    "switch": lambda P, factory: cs.switch_scenario(P, seed()),
    "walk": lambda P, factory: cs.walk_scenario(P, seed()),
    "walk_m10": lambda P, factory: cs.walk_scenario(P, seed(), ppm=-cs.WALK_PPM),
}


@cocotb.test()
async def corner(dut):
    """The corner named by +NNQ_CASE, bit-exact with the model."""
    name = case_name()
    if name not in CASES:
        raise TbError(f"unknown case {name}")
    _, verdict = await run_scenario(dut, CASES[name])
    finish([verdict])
