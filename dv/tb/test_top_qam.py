# =============================================================================
# test_top_qam.py : 16QAM convergence and noiseless phase offsets
# =============================================================================

import cocotb

import bits
import channel
import nnq_channel_stim as cs
from nnq_env import TbError, build_options, seed
from test_top_targets import case_name, finish, run_scenario

# 16QAM case with a carrier frequency offset left to the NCO and the search
OFFSET_PHASE_RAD = 0.10
OFFSET_HZ = 1e9


def phase_builder(fmt, phase):
    return lambda P, factory: cs.phase_scenario(P, seed(), fmt, phase)


def offset_scenario(P, run_seed):
    fmt = bits.QAM16
    cfg = channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=run_seed, fmt=fmt, sections=2,
                                dgd=0.03, carrier_phase_rad=OFFSET_PHASE_RAD,
                                freq_offset_hz=OFFSET_HZ)
    return cs.scenario_from(f"phase_{fmt}_{OFFSET_PHASE_RAD:g}_offset", P, cfg,
                            cs.setup_writes(fmt=fmt), fmt=fmt, phase=OFFSET_PHASE_RAD)


@cocotb.test()
async def qam(dut):
    """+NNQ_CASE=qam: 16QAM through the PMD channel, lock and bits.
    +NNQ_CASE=phase: fixed carrier phases without noise in both formats, and
    16QAM with a 1 GHz carrier offset, each run from reset, with no bit error
    after convergence."""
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
        env, verdict = await run_scenario(dut, lambda P, factory: offset_scenario(P, seed()), env)
        verdicts.append(verdict)
        finish(verdicts)
    else:
        raise TbError(f"unknown case {name}")
