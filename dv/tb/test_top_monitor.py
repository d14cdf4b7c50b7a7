# =============================================================================
# test_top_monitor.py : SNR estimate, PRBS checker and timing loop
# =============================================================================

import numpy as np

import cocotb

import bits
import channel
import nnq_expect as ex
import nnq_float
import nnq_model as nm
import study_timing
from nnq_env import NnqEnv, length, make_model

# -----------------------------------------------------------------------------
# Channel and loop settings
# -----------------------------------------------------------------------------

PMD = dict(sections=10, dgd=0.03, rms_lsb=32.0)
INGEST = (256 << 16) | (8 << 8) | 12
QAM_SCALE = 57
CR = (QAM_SCALE << 8) | 8

# SNR windows of 2^SNR_LOG2 beats, about a thousand symbols or more
SNR_LOG2 = {4: 8, 48: 6}

# Symbols after which the equalizer is taken as converged, per build
SETTLE = {4: 15000, 48: 48000}

# Largest difference between SNR_X or SNR_Y and the float estimate, dB
SNR_TOLERANCE_DB = 0.3

PRBS_SNR_DB = 20.0
PRBS31 = 3


class Recorder:
    """Arrival cycles of valid input beats and the DUT's output beats in order."""

    def __init__(self):
        self.arrivals = []
        self.soft = []
        self.bits = []
        self.ted = []

    def __call__(self, cycle, txn, lanes, out):
        if lanes is not None:
            self.arrivals.append(cycle)
        if out.valid:
            self.soft.append(out.soft.copy())
            self.bits.append(out.bits.copy())
        if out.ted_valid:
            self.ted.append((cycle, ex.sext(out.ted, 16)))


def channel_beats(P, symbols, snr_db, seed, payload="prbs15", **extra):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=snr_db, payload=payload,
                                **dict(PMD, **extra))
    out = channel.generate(cfg)
    beats = channel.to_beats(out.lanes, P)
    return out, [beats[:, b, :].astype(np.int64) for b in range(beats.shape[1])]


async def start(dut, max_cycles):
    env = NnqEnv(dut, max_cycles=max_cycles)
    model = make_model(env)
    model.log_enabled = False
    scoreboard = env.attach_model(model)
    recorder = Recorder()
    env.monitors.append(recorder)
    await env.start()
    await env.write("INGEST", INGEST)
    await env.write("CR", CR)
    return env, model, scoreboard, recorder


def snr_db(word):
    return ex.sext(word & 0xFFFF, 16) / 256.0

# -----------------------------------------------------------------------------
# SNR estimate against the float estimator on the DUT's own soft outputs
# -----------------------------------------------------------------------------


@cocotb.test()
async def snr_qpsk_12db(dut):
    """QPSK at 12 dB through 10 PMD sections: after convergence SNR_X and SNR_Y
    are within 0.3 dB of the float estimate on the same soft outputs."""
    env, model, scoreboard, recorder = await start(dut, 2000000)
    P = env.P
    win_log2 = SNR_LOG2.get(P, 6)
    window = 1 << win_log2
    await env.write("SNR_CTRL", win_log2)
    await env.commit()

    settle = SETTLE.get(P, 48000)
    first_window = -(-settle // (P * window))
    windows = length(first_window + 6, first_window + 2)
    _, beats = channel_beats(P, windows * window * P + 4 * P, 12.0, env.seed)
    beats = beats[:windows * window]
    env.adc.play(beats)
    await env.wait_cycles(2)
    start_cycle = recorder.arrivals[0]

    # read each window's value between its update and the next one
    readings = []
    for index in range(first_window, windows):
        await env.wait_until(start_cycle + (index + 1) * window + 100)
        readings.append((index, await env.read("SNR_X"), await env.read("SNR_Y")))
    await env.finish()

    assert scoreboard.beats == len(beats), f"{scoreboard.beats} of {len(beats)} beats compared"
    assert len(recorder.soft) == len(beats)
    for index, word_x, word_y in readings:
        soft = np.stack(recorder.soft[index * window:(index + 1) * window], axis=1)
        for pol, word in enumerate((word_x, word_y)):
            want = nnq_float.window_snr_db(soft[pol], bits.QPSK, QAM_SCALE)
            seen = snr_db(word)
            env.log.info(f"window {index} {'XY'[pol]}: SNR register {seen:.3f} dB, "
                         f"float {want:.3f} dB")
            assert word >> 16 == 1, f"window {index}: SNR_VALID clear (0x{word:08x})"
            assert abs(seen - want) <= SNR_TOLERANCE_DB, \
                f"window {index} {'XY'[pol]}: {seen:.3f} dB against float {want:.3f} dB"

# -----------------------------------------------------------------------------
# PRBS31 payload: sync, no errors after convergence, an injected burst
# -----------------------------------------------------------------------------


def prbs_flag_count(bit_beats, first, last):
    """PRBS31 flags of beats first to last - 1 of a (2, P) hard-bit list, per polarization."""
    stream = np.concatenate([np.stack(((b >> 1) & 1, b & 1), axis=2).reshape(2, -1)
                             for b in bit_beats[:last]], axis=1)
    start = first * 2 * bit_beats[0].shape[1]
    counts = []
    for pol in range(2):
        r = stream[pol]
        k = np.arange(max(start, 31), r.size)
        counts.append(int((r[k] ^ r[k - 28] ^ r[k - 31]).sum()))
    return counts


@cocotb.test()
async def prbs31_sync_and_burst(dut):
    """PRBS31 through the channel at 20 dB: both checkers in sync and no error
    counted after convergence, then a burst of inverted samples is counted."""
    env, model, scoreboard, recorder = await start(dut, 2000000)
    P = env.P
    await env.write("IRQ_ENABLE", 1 << 7)
    await env.write("PRBS_CTRL", PRBS31)
    await env.commit()

    settle = SETTLE.get(P, 48000) // P
    quiet = length(2000, 400) if P == 4 else length(300, 80)
    total = settle + 2 * quiet
    _, beats = channel_beats(P, total * P + 4 * P, PRBS_SNR_DB, env.seed, payload="prbs31")
    beats = beats[:total]

    # a burst of 12 inverted samples on lane XI
    burst = settle + quiet
    beats[burst] = beats[burst].copy()
    beats[burst][0, :12] = -beats[burst][0, :12]
    env.adc.play(beats)
    await env.wait_cycles(2)
    start_cycle = recorder.arrivals[0]

    # clear the counters after convergence, then watch a clean stretch
    await env.wait_until(start_cycle + settle + 60)
    await env.write("PRBS_ERR_X", 0)
    await env.write("PRBS_ERR_Y", 0)
    await env.write("IRQ_STATUS", 0xFF)
    cleared = env.cycle
    await env.wait_until(start_cycle + burst - 10 + 53)
    status = await env.read("PRBS_STATUS")
    clean = (await env.read("PRBS_ERR_X"), await env.read("PRBS_ERR_Y"))
    await env.finish()
    burst_counts = (await env.read("PRBS_ERR_X"), await env.read("PRBS_ERR_Y"))
    raw = await env.read("IRQ_RAW")
    sync_after = await env.read("PRBS_STATUS")
    env.log.info(f"sync 0x{status:x}, flags before the burst {clean}, after {burst_counts}, "
                 f"IRQ_RAW 0x{raw:02x}")

    assert scoreboard.beats == len(beats), f"{scoreboard.beats} of {len(beats)} beats compared"
    assert status == 3, f"PRBS_STATUS 0x{status:x} after convergence"
    assert clean == (0, 0), f"flags counted before the burst: {clean}"
    assert sum(burst_counts) > 0 and raw & (1 << 7), "burst not counted"
    assert sync_after == 3, f"sync lost after a short burst: PRBS_STATUS 0x{sync_after:x}"

    # the counters hold the flags of the output bits from the clear on
    first = cleared - start_cycle - 53 - 56 + 1
    expect = prbs_flag_count(recorder.bits, first, len(recorder.bits))
    assert list(burst_counts) == expect, f"counters {burst_counts}, flags in the output {expect}"

# -----------------------------------------------------------------------------
# Timing loop closed through a synthesizer model
# -----------------------------------------------------------------------------

# Beats per run, and the limits that the specification states for the loop at
# the reset values of KP_SHIFT and KI_SHIFT
TIMING_BEATS = {4: 6000, 48: 3000}
SETTLE_LIMIT = {4: 1000, 48: 2100}
RESIDUAL_LIMIT = {4: 0.08, 48: 0.02}


class Synthesizer:
    """Resamples a 2-sample-per-symbol record at a clock offset, steered by
    ted_o, and keeps the sampling-phase error of every beat it makes."""

    def __init__(self, env, source, ppm):
        self.env = env
        self.source = source
        self.ratio = 1.0 / (1.0 + ppm * 1e-6)
        self.position = study_timing.RECORD_START
        self.phase = study_timing.CENTER + study_timing.START_ERROR
        self.S = env.S
        self.errors = []
        self.remaining = 0

    def next_beat(self):
        start = self.position + self.phase
        self.errors.append(study_timing.wrap(start - study_timing.RECORD_START
                                             - study_timing.CENTER))
        times = start + np.arange(self.S) * self.ratio
        self.position += self.S * self.ratio
        return study_timing.sample_lanes(self.source, times)

    def __call__(self, cycle, txn, lanes, out):
        # A word steers beats made from the cycle of ted_valid_o on, which the
        # two queued beats put SYNTH_DELAY clocks behind it
        if out.ted_valid:
            self.phase -= study_timing.SYNTH_GAIN * ex.sext(out.ted, 16)
        if self.remaining > 0 and len(self.env.adc.items) < study_timing.SYNTH_DELAY:
            self.env.adc.play([self.next_beat()])
            self.remaining -= 1


async def timing_loop(dut, ppm):
    """The loop closed through the synthesizer model at the reset loop gains:
    the sampling phase settles within the stated time and stays within the
    stated residual error, and no re-center fires after settling."""
    env, model, scoreboard, recorder = await start(dut, 2000000)
    P = env.P
    ted_ctrl = nm.shadow_reset_values(P, 1)[nm.REG_TED_CTRL]
    await env.write("TED_CTRL", ted_ctrl | 1)
    await env.commit()

    beats = TIMING_BEATS[P]
    synth = Synthesizer(env, study_timing.source_record(P, beats, env.seed), ppm)
    synth.remaining = beats
    env.monitors.append(synth)

    while len(recorder.arrivals) < SETTLE_LIMIT[P]:
        await env.wait_cycles(16)
    recenter_settled = await env.read("CNT_RECENTER")
    while synth.remaining > 0:
        await env.wait_cycles(16)
    await env.finish()
    recenter_end = await env.read("CNT_RECENTER")

    errors = np.array(synth.errors)
    settle = study_timing.settling(errors)
    mean, rms, peak = study_timing.residual(errors, settle)
    words = np.array([w for _, w in recorder.ted])
    offset = -env.S * (1.0 - synth.ratio) / study_timing.SYNTH_GAIN
    env.log.info(f"{beats} beats at {ppm:+.0f} ppm, KP_SHIFT {ted_ctrl >> 8 & 0x1F}, "
                 f"KI_SHIFT {ted_ctrl >> 16 & 0x1F}: settled at beat {settle}, residual "
                 f"mean {mean:.4f} rms {rms:.4f} peak {peak:.4f} samples, word mean "
                 f"{words[settle:].mean():.1f} for {offset:.1f}, re-centers "
                 f"{recenter_settled} then {recenter_end}")
    assert scoreboard.beats == beats, f"{scoreboard.beats} of {beats} beats compared"
    assert settle <= SETTLE_LIMIT[P], f"settled at beat {settle}, limit {SETTLE_LIMIT[P]}"
    assert rms <= RESIDUAL_LIMIT[P], \
        f"residual phase error {rms:.4f} samples rms, limit {RESIDUAL_LIMIT[P]}"
    assert recenter_end == recenter_settled, "re-center fired after settling"


@cocotb.test()
async def timing_loop_plus_200ppm(dut):
    """Timing loop at +200 ppm."""
    await timing_loop(dut, 200.0)


@cocotb.test()
async def timing_loop_minus_200ppm(dut):
    """Timing loop at -200 ppm."""
    await timing_loop(dut, -200.0)
