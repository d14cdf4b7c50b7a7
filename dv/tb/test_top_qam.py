# =============================================================================
# test_top_qam.py : 16QAM convergence and noiseless phase offsets
# =============================================================================

import cocotb

import bits
import nnq_channel_stim as cs
from nnq_env import TbError, build_options, seed
from test_top_targets import case_name, finish, run_scenario


def phase_builder(fmt, phase):
    return lambda P, factory: cs.phase_scenario(P, seed(), fmt, phase)


@cocotb.test()
async def qam(dut):
    """+NNQ_CASE=qam: 16QAM through the PMD channel, lock and bits.
    +NNQ_CASE=phase: fixed carrier phases without noise in both formats,
    each run from reset, with no bit error after convergence."""
    name = case_name()
    if not build_options()[0]:
        raise TbError("16QAM cases need a build with 16QAM")
    if name == "qam":
        _, verdict = await run_scenario(dut, lambda P, factory: cs.qam_scenario(P, seed()))
        finish([verdict])
    elif name == "phase":
        verdicts = []
        env = None
        for fmt in (bits.QPSK, bits.QAM16):
            for phase in cs.PHASES_RAD:
                env, verdict = await run_scenario(dut, phase_builder(fmt, phase), env)
                verdicts.append(verdict)
        finish(verdicts)
    else:
        raise TbError(f"unknown case {name}")
