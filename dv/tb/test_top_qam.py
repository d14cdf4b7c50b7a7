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


# 16QAM gap case: the carrier steps by GAP_STEP_RAD while the input is away
GAP_PHASE_RAD = 0.30
GAP_STEP_RAD = 0.45
GAP_LOST = 40

# Output symbols after the gap that are not checked: the search window
GAP_EXCUSED = 16


def phase_builder(fmt, phase):
    return lambda P, factory: cs.phase_scenario(P, seed(), fmt, phase)


def offset_scenario(P, run_seed):
    fmt = bits.QAM16
    cfg = channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=run_seed, fmt=fmt, sections=2,
                                dgd=0.03, carrier_phase_rad=OFFSET_PHASE_RAD,
                                freq_offset_hz=OFFSET_HZ)
    return cs.scenario_from(f"phase_{fmt}_{OFFSET_PHASE_RAD:g}_offset", P, cfg,
                            cs.setup_writes(fmt=fmt), fmt=fmt, phase=OFFSET_PHASE_RAD)


def gap_scenario(P, run_seed):
    """Noiseless 16QAM whose carrier phase steps during a gap after settling.

    The same seed gives the same symbols at both phases, so the beats after
    the gap are taken from a second run of the channel at the new phase.
    """
    fmt = bits.QAM16
    links = [channel.generate(channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=run_seed,
                                                    fmt=fmt, sections=2, dgd=0.03,
                                                    carrier_phase_rad=phase))
             for phase in (GAP_PHASE_RAD, GAP_PHASE_RAD + GAP_STEP_RAD)]
    before, after = (cs.beats_of(link, P) for link in links)
    gap_beat = cs.PHASE_SETTLE[fmt] // P + 64
    entries = before[:gap_beat] + [None] * GAP_LOST + after[gap_beat:]
    source = list(range(len(before)))
    return cs.Scenario(f"qamgap_{fmt}", P, links[0], cs.setup_writes(fmt=fmt), entries, source,
                       info=dict(fmt=fmt, phase=GAP_PHASE_RAD, gap_beat=gap_beat))


def evaluate_gap(v):
    """No bit error after settling, but for the symbols after the gap that the
    butterfly and the search window still fill with pre-gap samples."""
    s = v.scenario
    fmt = s.info["fmt"]
    cs.check_no_restart(v, v.capture.t0)
    found = cs.bit_errors(s, v.capture, fmt, cs.PHASE_SETTLE[fmt])
    first = s.info["gap_beat"] * s.P
    excused = range(first, first + GAP_EXCUSED)
    inside = [n for a in found for n in a.error_symbols if n in excused]
    outside = [n for a in found for n in a.error_symbols if n not in excused]
    v.note(f"symbols in error: {len(inside)} of the first {GAP_EXCUSED} after the gap, "
           f"{len(outside)} elsewhere")
    if outside:
        v.fail(f"{len(outside)} symbols in error outside the gap's fill, first at {outside[0]}")
    if not bits.distinct(found):
        v.fail("both outputs on one polarization")


cs.EVALUATORS["qamgap"] = evaluate_gap


@cocotb.test()
async def qam(dut):
    """+NNQ_CASE=qam: 16QAM through the PMD channel, lock and bits.
    +NNQ_CASE=phase: fixed carrier phases without noise in both formats, and
    16QAM with a 1 GHz carrier offset, each run from reset, with no bit error
    after convergence.
    +NNQ_CASE=gap: noiseless 16QAM with a carrier phase step of 26 degrees
    during an input gap, with no bit error after convergence."""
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
    elif name == "gap":
        _, verdict = await run_scenario(dut, lambda P, factory: gap_scenario(P, seed()))
        finish([verdict])
    else:
        raise TbError(f"unknown case {name}")
