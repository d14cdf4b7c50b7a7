# =============================================================================
# test_top_monitor.py : SNR estimate, PRBS checker and timing loop
# =============================================================================

import numpy as np

import cocotb

import bits
import channel
import nnq_expect as ex
import nnq_float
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

TIMING_PPM = 200.0
# Sampling phase step of the synthesizer per LSB of the word, in samples
SYNTH_GAIN = 2.0 ** -12
KP_SHIFT = 6
KI_SHIFT = 12


class Synthesizer:
    """Resamples a 2-sample-per-symbol record at a clock offset, shifted by ted_o."""

    def __init__(self, env, source, ppm):
        self.env = env
        self.source = source
        self.ratio = 1.0 / (1.0 + ppm * 1e-6)
        self.position = 64.0
        self.phase = 0.0
        self.S = env.S
        self.phases = []

    def next_beat(self):
        times = self.position + np.arange(self.S) * self.ratio + self.phase
        self.position += self.S * self.ratio
        lanes = [channel.interpolate(self.source[lane], times, half=12) for lane in range(4)]
        return np.clip(np.round(lanes), -128, 127).astype(np.int64)

    def __call__(self, cycle, txn, lanes, out):
        if out.ted_valid:
            self.phase -= SYNTH_GAIN * ex.sext(out.ted, 16)
        self.phases.append(self.phase)
        if self.remaining > 0 and len(self.env.adc.items) < 2:
            self.env.adc.play([self.next_beat()])
            self.remaining -= 1


@cocotb.test()
async def timing_loop_closed(dut):
    """A sampling-clock offset with the loop closed through a synthesizer model:
    the timing error settles and no re-center fires after convergence."""
    env, model, scoreboard, recorder = await start(dut, 2000000)
    P = env.P
    await env.write("TED_CTRL", (KI_SHIFT << 16) | (KP_SHIFT << 8) | 1)
    await env.commit()

    beats = length(6000 if P == 4 else 1500, 1500 if P == 4 else 400)
    cfg = channel.ChannelConfig(symbols=(beats + 64) * P, seed=env.seed, snr_db=20.0, **PMD)
    synth = Synthesizer(env, channel.generate(cfg).lanes.astype(float), TIMING_PPM)
    synth.remaining = beats
    env.monitors.append(synth)

    half = beats // 2
    while len(recorder.arrivals) < half:
        await env.wait_cycles(16)
    recenter_mid = await env.read("CNT_RECENTER")
    while synth.remaining > 0:
        await env.wait_cycles(16)
    await env.finish()
    recenter_end = await env.read("CNT_RECENTER")
    integ = ex.sext(await env.read("TED_INTEG"), 32)

    words = np.array([w for _, w in recorder.ted])
    tail = words[len(words) // 2:]
    env.log.info(f"{beats} beats at {TIMING_PPM} ppm: re-centers {recenter_mid} then "
                 f"{recenter_end}, integrator {integ}, word mean {tail.mean():.1f} "
                 f"sd {tail.std():.1f}, phase {synth.phase:.3f} samples")
    assert scoreboard.beats == beats, f"{scoreboard.beats} of {beats} beats compared"
    assert recenter_end == recenter_mid, "re-center fired after convergence"

    # the word carries the clock offset, samples run early by S (1 - ratio) a beat
    drift = -env.S * (1.0 - synth.ratio) / SYNTH_GAIN
    assert abs(tail.mean() - drift) < 0.25 * abs(drift), \
        f"word mean {tail.mean():.1f}, offset {drift:.1f}"
