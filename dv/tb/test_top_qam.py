# =============================================================================
# test_top_qam.py : 16QAM convergence and noiseless phase offsets
# =============================================================================

import cocotb
import numpy as np

import bits
import channel
import nnq_channel_stim as cs
from nnq_env import TbError, build_options, seed
from nnq_model import SEARCH_SPAN
from test_top_targets import case_name, finish, run_scenario

# 16QAM case with a carrier frequency offset left to the NCO and the search
OFFSET_PHASE_RAD = 0.10
OFFSET_HZ = 1e9

# Fixed phase of the short 16QAM case, one of cs.PHASES_RAD
LAYOUT_PHASE_RAD = 0.30


# 16QAM with noise in the layout build: bits are counted from BER_SETTLE
# symbols after lock, and fewer than NOISE_MIN_BITS counted fails the case
NOISE_SYMBOLS = 32_000
NOISE_MIN_BITS = 100_000


# 16QAM gap case: the carrier steps by GAP_STEP_RAD while the input is away
GAP_PHASE_RAD = 0.30
GAP_STEP_RAD = 0.45
GAP_LOST = 40

# Symbols on each side of the gap over which the quadrant rotation is taken
GAP_ROTATION_SPAN = 2048

# Rotation step of the center section under lock
POLSTEP_DEG = 20.0

# Rotation step of the walk case, the largest of target 4
WALK_STEP_DEG = 35.0


def phase_builder(fmt, phase):
    return lambda P, factory: cs.phase_scenario(P, seed(), fmt, phase)


def offset_scenario(P, run_seed):
    fmt = bits.QAM16
    cfg = channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=run_seed, fmt=fmt, sections=2,
                                dgd=0.03, carrier_phase_rad=OFFSET_PHASE_RAD,
                                freq_offset_hz=OFFSET_HZ)
    return cs.scenario_from(f"phase_{fmt}_{OFFSET_PHASE_RAD:g}_offset", P, cfg,
                            cs.setup_writes(P, fmt=fmt), fmt=fmt, phase=OFFSET_PHASE_RAD)


def noise_scenario(P, run_seed):
    scenario = cs.qam_scenario(P, run_seed, symbols=NOISE_SYMBOLS)
    scenario.name = "qamnoise"
    return scenario


def evaluate_noise(v):
    """Lock, no restart and the 16QAM bound on the bit error ratio after convergence."""
    lock = cs.check_lock_within(v, cs.LOCK_TARGET)
    cs.check_no_restart(v, v.capture.t0)
    if lock is None:
        return
    start = cs.output_symbol_at_cycle(v.scenario, v.capture, lock) + cs.BER_SETTLE
    found = cs.check_ber(v, bits.QAM16, start, cs.BER_QAM)
    count = sum(a.bits for a in found)
    if count < NOISE_MIN_BITS:
        v.fail(f"{count} bits counted after convergence, fewer than {NOISE_MIN_BITS}")


cs.EVALUATORS["qamnoise"] = evaluate_noise


def gap_scenario(P, run_seed, step=GAP_STEP_RAD):
    """Noiseless 16QAM whose carrier phase steps during a gap after settling.

    The same seed gives the same symbols at both phases, so the beats after
    the gap are taken from a second run of the channel at the new phase.
    """
    fmt = bits.QAM16
    links = [channel.generate(channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=run_seed,
                                                    fmt=fmt, sections=2, dgd=0.03,
                                                    carrier_phase_rad=phase))
             for phase in (GAP_PHASE_RAD, GAP_PHASE_RAD + step)]
    before, after = (cs.beats_of(link, P) for link in links)
    gap_beat = cs.PHASE_SETTLE[fmt] // P + 64
    entries = before[:gap_beat] + [None] * GAP_LOST + after[gap_beat:]
    source = list(range(len(before)))
    return cs.Scenario(f"qamgap_{fmt}_{step:g}", P, links[0], cs.setup_writes(P, fmt=fmt), entries,
                       source, info=dict(fmt=fmt, phase=GAP_PHASE_RAD, gap_beat=gap_beat))


def gap_fill(B, delay):
    """Output symbols after the gap in the sub-blocks whose search window holds
    an output that the butterfly formed from symbols sent before the gap."""
    K = SEARCH_SPAN // B
    blocks = -(-max(delay, 0) // B)
    return B * (blocks + K - 1) if blocks else 0


def quadrant_turns(s, capture, alignment):
    """Quadrant of every output symbol less that of its transmitted symbol."""
    rx = capture.soft_stream()[alignment.rx_pol]
    tx = cs.tx_for_outputs(s, capture, "tx_quads")[alignment.tx_pol]
    n = np.arange(max(alignment.delay, 0), rx.size)
    turns = np.zeros(rx.size, dtype=np.int64)
    turns[n] = (bits.quadrant(rx[n].real, rx[n].imag) - tx[n - alignment.delay]) % 4
    return turns


def evaluate_gap(v):
    """No bit error after settling but in the gap's fill and its tail.

    The fill is every sub-block whose search window holds an output formed
    from symbols sent before the gap, which carry the old carrier phase. The
    tail is bits 1 and 0 of the next symbol, which the decoder takes against
    the last symbol of the fill (bits.split_gap_errors).
    """
    s = v.scenario
    fmt = s.info["fmt"]
    cs.check_no_restart(v, v.capture.t0)
    found = cs.bit_errors(s, v.capture, fmt, cs.PHASE_SETTLE[fmt])
    rx = v.capture.bit_stream()
    tx = cs.tx_for_outputs(s, v.capture, "tx_values")
    first = s.info["gap_beat"] * s.P
    inside = tail = 0
    outside = []
    for a in found:
        excused = gap_fill(v.model.B, a.delay)
        wrong = np.zeros(rx.shape[1], dtype=np.int64)
        n = a.error_symbols
        wrong[n] = (rx[a.rx_pol, n] ^ tx[a.tx_pol, n - a.delay]) & 0xF
        split = bits.split_gap_errors(wrong, quadrant_turns(s, v.capture, a), first, excused,
                                      GAP_ROTATION_SPAN)
        v.note(f"output {a.rx_pol}: fill of {excused} symbols at delay {a.delay}, quadrant "
               f"rotation {split.before} before the gap and {split.after} after it")
        inside += split.fill.size
        tail += split.tail.size
        outside.extend(split.other.tolist())
    v.note(f"symbols in error: {inside} in the fill, {tail} in its tail, {len(outside)} elsewhere")
    if outside:
        v.fail(f"{len(outside)} symbols in error outside the gap's fill, first at {min(outside)}")
    if not bits.distinct(found):
        v.fail("both outputs on one polarization")


cs.EVALUATORS["qamgap"] = evaluate_gap


@cocotb.test()
async def qam(dut):
    """+NNQ_CASE=qam: 16QAM through the PMD channel, lock and bits.
    +NNQ_CASE=phase: fixed carrier phases without noise in both formats, and
    16QAM with a 1 GHz carrier offset, each run from reset, with no bit error
    after convergence.
    +NNQ_CASE=phase_16qam: the 16QAM part of phase, one fixed phase
    (LAYOUT_PHASE_RAD) and the 1 GHz offset, short enough for the layout
    build in CI.
    +NNQ_CASE=noise: 16QAM at 22 dB through the PMD channel, short enough
    for the layout build in CI, with the bit error ratio bound counted from
    10,000 symbols after lock.
    +NNQ_CASE=gap: noiseless 16QAM with a carrier phase step of 26 degrees
    during an input gap, with no bit error after convergence.
    +NNQ_CASE=gap_still: the same gap without the phase step.
    +NNQ_CASE=polstep: 16QAM with a PRBS31 payload, a 20-degree rotation step
    of the center section 600 beats or more after lock. Lock must drop
    within two windows, never stand over flagged bits after them, and
    return with clean bits within 50,000 symbols without a restart.
    +NNQ_CASE=polstep_walk: the same step of 35 degrees with T_WALK at 0 for
    the decision of the second good window of the relock. The walk centroid
    of this channel stays far below the reset T_WALK, so the write makes the
    walk test fire there, and the re-center falls between good windows. Lock
    must return on the decision of the third good window, counted through
    the re-center, within 50,000 symbols and without a restart.
    +NNQ_CASE=polstep_walk_short: polstep_walk ending eight windows after
    the relock."""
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
    elif name == "phase_16qam":
        env, fixed = await run_scenario(dut, phase_builder(bits.QAM16, LAYOUT_PHASE_RAD))
        _, offset = await run_scenario(dut, lambda P, factory: offset_scenario(P, seed()), env)
        finish([fixed, offset])
    elif name == "noise":
        _, verdict = await run_scenario(dut, lambda P, factory: noise_scenario(P, seed()))
        finish([verdict])
    elif name == "gap":
        _, verdict = await run_scenario(dut, lambda P, factory: gap_scenario(P, seed()))
        finish([verdict])
    elif name == "gap_still":
        _, verdict = await run_scenario(dut, lambda P, factory: gap_scenario(P, seed(), step=0.0))
        finish([verdict])
    elif name == "polstep":
        _, verdict = await run_scenario(
            dut, lambda P, factory: cs.polstep_scenario(P, seed(), POLSTEP_DEG, factory))
        finish([verdict])
    elif name in ("polstep_walk", "polstep_walk_short"):
        short = name.endswith("_short")
        _, verdict = await run_scenario(
            dut, lambda P, factory: cs.polwalk_scenario(P, seed(), WALK_STEP_DEG, factory, short))
        finish([verdict])
    else:
        raise TbError(f"unknown case {name}")
