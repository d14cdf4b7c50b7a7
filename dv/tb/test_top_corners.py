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
    "limits": lambda P, factory: cs.limits_scenario(P, seed(), factory),
    "switch": lambda P, factory: cs.switch_scenario(P, seed()),
    "walk": lambda P, factory: cs.walk_scenario(P, seed()),
    "walk_m10": lambda P, factory: cs.walk_scenario(P, seed(), ppm=-cs.WALK_PPM),
}


def check_never_mixed(verdict):
    """Lock is never reported over a window in which an output carries no
    single transmitted polarization."""
    scenario, capture = verdict.scenario, verdict.capture
    locks = cs.window_locks(scenario, capture)
    mixed = [w for w in verdict.windows if min(w.carried) < 0
             and locks[w.first:w.first + cs.POL_WINDOW].any()]
    verdict.note(f"{len([w for w in verdict.windows if min(w.carried) < 0])} windows with a mixed "
                 f"output, {len(mixed)} of them under lock")
    if mixed:
        verdict.fail(f"lock reported on mixed outputs in {len(mixed)} windows, first at output "
                     f"symbol {mixed[0].first} (rho {mixed[0].rho.round(2).tolist()})")


# Corners whose outputs must never be locked while mixed
NEVER_MIXED = ("coupling45",)


@cocotb.test()
async def corner(dut):
    """The corner named by +NNQ_CASE, bit-exact with the model."""
    name = case_name()
    if name not in CASES:
        raise TbError(f"unknown case {name}")
    env, verdict = await run_scenario(dut, CASES[name])
    if name in NEVER_MIXED:
        failures = len(verdict.failures)
        check_never_mixed(verdict)
        env.log.info(f"  {verdict.notes[-1]}")
        for failure in verdict.failures[failures:]:
            env.log.error(f"  {failure}")
    finish([verdict])
