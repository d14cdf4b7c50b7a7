# =============================================================================
# test_carrier.py : carrier recovery unit tests against the reference model
# =============================================================================
import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from carrier_ref import (
    FMT_16QAM,
    INPUT_OFFSET,
    LATENCY,
    SEARCH_OFFSET,
    SEARCH_SPAN,
    SLIP_REPEAT,
    SLIP_SKIP,
    SOFT_W,
    UNWRAP_OFFSET,
    Y_W,
    CarrierRef,
    rot,
    wrapq,
)

POLS = 2
CLOCK_NS = 2

# Ring thresholds of the error unit at reset
RDE_TH12 = 4915
RDE_TH23 = 11469


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


class Stimulus:
    """Per-cycle inputs of one segment, indexed by input cycle."""

    def __init__(self, syms, n_cycles, rng):
        self.p = syms
        self.n = n_cycles
        self.valid = np.ones(n_cycles, dtype=bool)
        self.yr = np.zeros((n_cycles, POLS, syms), dtype=np.int64)
        self.yi = np.zeros((n_cycles, POLS, syms), dtype=np.int64)
        self.freq_en = np.ones(n_cycles, dtype=bool)
        self.freq_shift = np.full(n_cycles, 4, dtype=np.int64)
        self.bypass = np.zeros(n_cycles, dtype=bool)
        self.restart = np.zeros(n_cycles, dtype=bool)
        self.track = np.ones(n_cycles, dtype=bool)
        self.qam_scale = np.full(n_cycles, 57, dtype=np.int64)
        self.fmt = np.zeros(n_cycles, dtype=np.int64)
        self.th12 = np.full(n_cycles, RDE_TH12, dtype=np.int64)
        self.th23 = np.full(n_cycles, RDE_TH23, dtype=np.int64)
        self.slip = np.zeros(n_cycles, dtype=np.int64)
        self.first = rng.random(n_cycles) < 0.1
        self.hold = rng.random(n_cycles) < 0.05
        self.tag_rest = rng.integers(0, 1 << 50, size=n_cycles, dtype=np.int64)

    def random_symbols(self, rng):
        half = 1 << (Y_W - 1)
        self.yr = rng.integers(-half, half, size=self.yr.shape, dtype=np.int64)
        self.yi = rng.integers(-half, half, size=self.yi.shape, dtype=np.int64)

    def modulate(self, rng, points, freq_turns, phase_noise_rad, noise_rms, start_phase):
        """Places the symbols of a continuous carrier on the valid beats. A
        beat marked SKIP starts one symbol later in time and REPEAT one
        earlier, as after a re-center, so the carrier phase runs on."""
        beats = np.flatnonzero(self.valid)
        moves = np.where(self.slip == SLIP_SKIP, 1, np.where(self.slip == SLIP_REPEAT, -1, 0))
        starts = np.arange(len(beats)) * self.p + np.cumsum(moves[beats])
        first = int(starts.min()) if len(beats) else 0
        count = int(starts.max()) + self.p - first if len(beats) else 0
        steps = 2 * np.pi * freq_turns + phase_noise_rad * rng.standard_normal(count)
        phase = start_phase + np.cumsum(steps)
        sig = points(count) * np.exp(1j * phase)[None, :]
        sig += noise_rms * (rng.standard_normal(sig.shape) + 1j * rng.standard_normal(sig.shape))
        half = 1 << (Y_W - 1)
        re = np.clip(np.round(sig.real), -half, half - 1).astype(np.int64)
        im = np.clip(np.round(sig.imag), -half, half - 1).astype(np.int64)
        for c, start in zip(beats, starts - first):
            self.yr[c] = re[:, start : start + self.p]
            self.yi[c] = im[:, start : start + self.p]

    def qpsk(self, rng, amplitude, freq_turns, phase_noise_rad, noise_rms, start_phase=0.3):
        """QPSK on both polarizations with a carrier frequency offset and
        Wiener phase noise. Symbols advance only on valid beats."""

        def points(count):
            data = rng.integers(0, 4, size=(POLS, count))
            return amplitude * np.sqrt(2) * np.exp(1j * (np.pi / 4 + np.pi / 2 * data))

        self.modulate(rng, points, freq_turns, phase_noise_rad, noise_rms, start_phase)

    def qam16(self, rng, scale, freq_turns, phase_noise_rad, noise_rms, start_phase):
        """16QAM with the points at plus or minus scale / 2 and 3 scale / 2."""

        def points(count):
            levels = np.array([-3, -1, 1, 3]) * scale / 2
            return levels[rng.integers(0, 4, size=(POLS, count))] + 1j * levels[
                rng.integers(0, 4, size=(POLS, count))
            ]

        self.modulate(rng, points, freq_turns, phase_noise_rad, noise_rms, start_phase)

    def random_runs(self, rng, values, min_len, max_len, weights=None):
        """A sequence that changes value at random run boundaries."""
        out = np.empty(self.n, dtype=np.int64)
        c = 0
        while c < self.n:
            length = int(rng.integers(min_len, max_len + 1))
            out[c : c + length] = rng.choice(values, p=weights)
            c += length
        return out

    def random_slips(self, rng, rate):
        """SKIP or REPEAT on a random few valid beats, NONE elsewhere."""
        marked = self.valid & (rng.random(self.n) < rate)
        self.slip = np.where(marked, rng.choice([SLIP_SKIP, SLIP_REPEAT], size=self.n), 0)

    def tag(self, c, tag_w):
        """valid, first, fmt, phase, slip, hold, loss of signal and the
        gradient positions, from the top bit down. phase, the loss bit and
        the positions are random, and first and hold are only ever set on a
        valid beat."""
        rest = int(self.tag_rest[c])
        low = tag_w - 8
        value = int(self.valid[c])
        value = (value << 1) | int(self.first[c] and self.valid[c])
        value = (value << 1) | int(self.fmt[c])
        value = (value << 1) | ((rest >> (low + 1)) & 1)
        value = (value << 2) | int(self.slip[c])
        value = (value << 1) | int(self.hold[c] and self.valid[c])
        value = (value << 1) | ((rest >> (low + 2)) & 1)
        return (value << low) | (rest & ((1 << low) - 1))


def pack_beat(yr, yi, syms):
    mask = (1 << Y_W) - 1
    value = 0
    for pol in range(POLS):
        for n in range(syms):
            word = ((int(yr[pol, n]) & mask) << Y_W) | (int(yi[pol, n]) & mask)
            value |= word << ((pol * syms + n) * 2 * Y_W)
    return value


def unpack_soft(value, syms):
    mask = (1 << SOFT_W) - 1
    half = 1 << (SOFT_W - 1)
    out_r = np.zeros((POLS, syms), dtype=np.int64)
    out_i = np.zeros((POLS, syms), dtype=np.int64)
    for pol in range(POLS):
        for n in range(syms):
            word = value >> ((pol * syms + n) * 2 * SOFT_W)
            re = (word >> SOFT_W) & mask
            im = word & mask
            out_r[pol, n] = re - 2 * half if re >= half else re
            out_i[pol, n] = im - 2 * half if im >= half else im
    return out_r, out_i


# -----------------------------------------------------------------------------
# Driver and checker
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.p = int(dut.SYMS_PER_CLK.value)
        self.b = int(dut.SUBBLOCK.value)
        self.en_16qam = bool(int(dut.EN_16QAM.value))
        self.tag_w = len(dut.tag_i)
        assert len(dut.y_i) == POLS * self.p * 2 * Y_W
        self.errors = []

    def idle_inputs(self):
        self.dut.y_i.value = 0
        self.dut.tag_i.value = 0
        self.dut.freq_en_i.value = 0
        self.dut.freq_shift_i.value = 0
        self.dut.qam_scale_i.value = 0
        self.dut.restart_i.value = 0
        self.dut.track_i.value = 0
        self.dut.cr_bypass_i.value = 0
        self.dut.rde_th12_i.value = 0
        self.dut.rde_th23_i.value = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.idle_inputs()
        await self.hold_reset(4)

    async def hold_reset(self, cycles):
        """Asserts reset for about the given number of clocks. The next
        segment releases it at the falling edge that starts its cycle 0."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.check_tag(0, "reset")

    def check_tag(self, expected, where):
        got = self.dut.tag_o.value
        if not got.is_resolvable or got.to_unsigned() != expected:
            self.errors.append(f"{where}: tag_o {got} expected {expected:#x}")

    async def run_segment(self, stim, drain=LATENCY, name="segment", probe=None):
        """Drives one segment from reset release and checks every output
        cycle up to n + drain against the model. probe(k) is called in every
        cycle k before its inputs are driven."""
        if not self.en_16qam:
            stim.fmt[:] = 0
        ref = CarrierRef(self.p, self.b, self.en_16qam)
        exp_r, exp_i = ref.run(stim)
        self.ref = ref
        checked = 0
        for k in range(stim.n + drain):
            # Cycle k starts here: read its outputs, then drive its inputs
            await FallingEdge(self.dut.clk)
            if k == 0:
                self.dut.rst_n.value = 1
            if probe is not None:
                probe(k)
            src = k - LATENCY
            self.check_tag(stim.tag(src, self.tag_w) if src >= 0 else 0, f"{name} cycle {k}")
            if src >= 0 and stim.valid[src]:
                got = self.dut.soft_o.value
                if not got.is_resolvable:
                    self.errors.append(f"{name} beat {src}: soft_o unresolved")
                else:
                    got_r, got_i = unpack_soft(got.to_unsigned(), self.p)
                    if not (np.array_equal(got_r, exp_r[src]) and np.array_equal(got_i, exp_i[src])):
                        bad = np.argwhere((got_r != exp_r[src]) | (got_i != exp_i[src]))
                        pol, n = bad[0]
                        self.errors.append(
                            f"{name} beat {src}: {len(bad)} symbols differ, first pol {pol} n {n}: "
                            f"got ({got_r[pol, n]}, {got_i[pol, n]}) "
                            f"expected ({exp_r[src][pol, n]}, {exp_i[src][pol, n]})"
                        )
                    checked += 1
            if k < stim.n:
                self.dut.y_i.value = pack_beat(stim.yr[k], stim.yi[k], self.p)
                self.dut.tag_i.value = stim.tag(k, self.tag_w)
                self.dut.freq_en_i.value = int(stim.freq_en[k])
                self.dut.freq_shift_i.value = int(stim.freq_shift[k])
                self.dut.qam_scale_i.value = int(stim.qam_scale[k])
                self.dut.restart_i.value = int(stim.restart[k])
                self.dut.track_i.value = int(stim.track[k])
                self.dut.cr_bypass_i.value = int(stim.bypass[k])
                self.dut.rde_th12_i.value = int(stim.th12[k])
                self.dut.rde_th23_i.value = int(stim.th23[k])
            else:
                self.idle_inputs()
        self.dut._log.info(f"{name}: {checked} beats checked")
        self.last_expected = (exp_r, exp_i)
        return exp_r, exp_i, checked

    def finish(self):
        for line in self.errors[:20]:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches"


def random_thresholds(stim, rng):
    """Ring thresholds that change under traffic, with the ends of their
    range, so that no symbol, every symbol or one ring alone is kept."""
    top = (1 << 20) - 1
    stim.th12 = stim.random_runs(rng, [0, 1, RDE_TH12, 65536, top], 1, 20)
    stim.th23 = stim.random_runs(rng, [0, RDE_TH12, RDE_TH23, 200000, top], 1, 20)


def qpsk_quality(soft_r, soft_i, valid, skip_beats):
    """Fraction of symbols within 20 degrees of a QPSK point after the
    first skip_beats valid beats (any quadrant rotation is accepted)."""
    beats = np.flatnonzero(valid)[skip_beats:]
    z = soft_r[beats] + 1j * soft_i[beats]
    deviation = np.angle(-(z**4)) / 4
    return float(np.mean(np.abs(np.degrees(deviation)) < 20.0))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_random_symbols(dut):
    """Full-range random symbols, gaps, and FREQ_EN, FREQ_SHIFT, CR_BYPASS and
    the supervisor state changing under traffic."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(101)
    stim = Stimulus(bench.p, 260 if bench.p > 8 else 700, rng)
    stim.random_symbols(rng)
    stim.valid = rng.random(stim.n) < 0.75
    stim.freq_en = stim.random_runs(rng, [0, 1], 3, 40, [0.25, 0.75]).astype(bool)
    stim.freq_shift = stim.random_runs(rng, np.arange(16), 1, 30)
    stim.bypass = stim.random_runs(rng, [0, 1], 1, 25, [0.7, 0.3]).astype(bool)
    stim.fmt = stim.random_runs(rng, [0, 1], 1, 8)
    stim.qam_scale = stim.random_runs(rng, np.arange(256), 1, 20)
    stim.random_slips(rng, 0.1)
    random_thresholds(stim, rng)
    stim.track = stim.random_runs(rng, [0, 1], 2, 40, [0.3, 0.7]).astype(bool)
    await bench.run_segment(stim, name="random")
    bench.finish()


@cocotb.test()
async def test_small_signal(dut):
    """Small random symbols keep the frequency accumulator near zero, where
    its lowest bits move the CORDIC angle, and silent beats and sub-blocks
    give the angle of zero."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(505)
    stim = Stimulus(bench.p, 200 if bench.p > 8 else 600, rng)
    scale = stim.random_runs(rng, [12, 20, 28, 40], 5, 40)
    stim.random_symbols(rng)
    stim.yr = stim.yr * scale[:, None, None] // 512
    stim.yi = stim.yi * scale[:, None, None] // 512
    # Silent beats and sub-blocks hit the angle of zero
    for c in np.flatnonzero(rng.random(stim.n) < 0.1):
        stim.yr[c] = 0
        stim.yi[c] = 0
    for c in np.flatnonzero(rng.random(stim.n) < 0.2):
        pol = int(rng.integers(0, POLS))
        first = int(rng.integers(0, bench.p // bench.b)) * bench.b
        stim.yr[c, pol, first : first + bench.b] = 0
        stim.yi[c, pol, first : first + bench.b] = 0
    stim.valid = rng.random(stim.n) < 0.85
    stim.freq_en = stim.random_runs(rng, [0, 1], 5, 80, [0.1, 0.9]).astype(bool)
    stim.freq_shift = stim.random_runs(rng, np.arange(16), 1, 20)
    await bench.run_segment(stim, name="small")
    bench.finish()


@cocotb.test()
async def test_qpsk_offset(dut):
    """QPSK with a carrier frequency offset, phase noise and noise. Bit-exact,
    and the recovered constellation must sit on the QPSK points."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(202)
    n_cycles = 220 if bench.p > 8 else 900
    stim = Stimulus(bench.p, n_cycles, rng)
    stim.valid = rng.random(stim.n) < 0.9
    stim.freq_shift[:] = 3
    stim.qpsk(rng, amplitude=64, freq_turns=0.004, phase_noise_rad=0.01, noise_rms=4.0)
    exp_r, exp_i, _ = await bench.run_segment(stim, name="qpsk")
    bench.finish()

    skip = 120 if bench.p > 8 else 400
    quality = qpsk_quality(exp_r, exp_i, stim.valid, skip)
    dut._log.info(f"qpsk: {quality:.4f} of symbols within 20 degrees of a QPSK point")
    assert quality > 0.97, f"recovered constellation is off, only {quality:.3f} on the QPSK points"


@cocotb.test()
async def test_gaps_and_modes(dut):
    """QPSK with long input gaps, FREQ_EN switched off and on, CR_BYPASS
    toggled every few beats and FREQ_SHIFT changed under traffic."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(303)
    n_cycles = 300 if bench.p > 8 else 800
    stim = Stimulus(bench.p, n_cycles, rng)
    for start in rng.choice(np.arange(20, n_cycles - 60), size=5, replace=False):
        stim.valid[start : start + int(rng.integers(5, 45))] = False
    off = int(n_cycles * 0.4)
    stim.freq_en[off : off + 17] = False
    stim.freq_en[off + 40 : off + 41] = False
    stim.freq_shift = stim.random_runs(rng, [0, 2, 3, 5, 8, 15], 10, 60)
    stim.bypass = stim.random_runs(rng, [0, 1], 1, 6).astype(bool)
    stim.qpsk(rng, amplitude=60, freq_turns=-0.007, phase_noise_rad=0.02, noise_rms=6.0)
    await bench.run_segment(stim, name="gaps")
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A short reset in mid-traffic loses the beats in flight and restarts
    every loop, history and tag from its reset value."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(404)
    first = Stimulus(bench.p, 90, rng)
    first.valid = rng.random(first.n) < 0.9
    first.qpsk(rng, amplitude=64, freq_turns=0.01, phase_noise_rad=0.01, noise_rms=4.0)
    await bench.run_segment(first, drain=0, name="before reset")
    await bench.hold_reset(2)
    second = Stimulus(bench.p, 150, rng)
    second.qpsk(rng, amplitude=64, freq_turns=-0.003, phase_noise_rad=0.01, noise_rms=4.0)
    await bench.run_segment(second, name="after reset")
    bench.finish()


@cocotb.test()
async def test_reset_across_phase_wrap(dut):
    """Reset between two clean QPSK segments whose carrier phases lie on
    either side of the quarter-turn wrap. The unwrap must start from its
    reset history, not from the last phase seen before reset."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(606)
    segments = []
    for start_phase in (0.7, -0.7):
        stim = Stimulus(bench.p, 80, rng)
        stim.freq_en[:] = False
        stim.qpsk(rng, amplitude=64, freq_turns=0.0, phase_noise_rad=0.0, noise_rms=1.0,
                  start_phase=start_phase)
        segments.append(stim)
    await bench.run_segment(segments[0], drain=0, name="upper phase")
    await bench.hold_reset(2)
    await bench.run_segment(segments[1], name="lower phase")
    bench.finish()


def nearest_qam16(soft_r, soft_i, scale):
    """Per symbol, the index of the nearest 16QAM point on each axis."""
    levels = np.array([-3, -1, 1, 3]) * scale / 2
    return (
        np.argmin(np.abs(soft_r[..., None] - levels), axis=-1),
        np.argmin(np.abs(soft_i[..., None] - levels), axis=-1),
    )


@cocotb.test()
async def test_16qam_random(dut):
    """Full-range random symbols with the format switching beat by beat,
    QAM_SCALE changing under traffic (0 and 255 included), slips, gaps and
    the supervisor entering and leaving TRACK."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(707)
    stim = Stimulus(bench.p, 200 if bench.p > 8 else 600, rng)
    stim.random_symbols(rng)
    stim.valid = rng.random(stim.n) < 0.8
    stim.fmt = rng.integers(0, 2, size=stim.n)
    stim.qam_scale = stim.random_runs(rng, [0, 1, 20, 57, 100, 170, 255], 1, 12)
    stim.freq_shift = stim.random_runs(rng, np.arange(16), 1, 30)
    stim.bypass = stim.random_runs(rng, [0, 1], 1, 25, [0.85, 0.15]).astype(bool)
    stim.random_slips(rng, 0.1)
    # Silent sub-blocks tie every test phase, which the lowest one must win
    for c in np.flatnonzero(rng.random(stim.n) < 0.15):
        pol = int(rng.integers(0, POLS))
        first = int(rng.integers(0, bench.p // bench.b)) * bench.b
        stim.yr[c, pol, first : first + bench.b] = 0
        stim.yi[c, pol, first : first + bench.b] = 0
    random_thresholds(stim, rng)
    stim.track = stim.random_runs(rng, [0, 1], 2, 40, [0.3, 0.7]).astype(bool)
    await bench.run_segment(stim, name="16qam random")
    bench.finish()


@cocotb.test()
async def test_16qam_fixed_phase(dut):
    """Clean 16QAM at a fixed phase offset on each test phase in turn, with
    a restart between offsets. The refined search must return the offset
    within one step of the rotation table (64 units) for every sub-block,
    and every symbol must land on its own point, up to one quarter turn per
    unwrap anchor at the offset of -45 degrees."""
    bench = Bench(dut)
    await bench.start()
    if not bench.en_16qam:
        dut._log.info("build without 16QAM: the search is absent")
        return
    rng = np.random.default_rng(808)
    scale = 57
    offsets = [-8, -5, -1, 0, 3, 7]
    per_offset = 24
    stim = Stimulus(bench.p, per_offset * len(offsets), rng)
    stim.freq_en[:] = False
    stim.fmt[:] = FMT_16QAM
    stim.qam_scale[:] = scale
    levels = np.array([-3, -1, 1, 3]) * scale / 2
    sent_r = rng.integers(0, 4, size=(stim.n, POLS, bench.p))
    sent_i = rng.integers(0, 4, size=(stim.n, POLS, bench.p))
    expected_theta = np.zeros(stim.n, dtype=np.int64)
    for k, step in enumerate(offsets):
        span = slice(k * per_offset, (k + 1) * per_offset)
        z = (levels[sent_r[span]] + 1j * levels[sent_i[span]]) * np.exp(2j * np.pi * step / 64)
        stim.yr[span] = np.round(z.real).astype(np.int64)
        stim.yi[span] = np.round(z.imag).astype(np.int64)
        expected_theta[span] = step * 1024
        # A restart between offsets, in the cycle in which the last beat of
        # the old offset writes the search history, so the window of the
        # first beat of the new one holds no old costs
        stim.restart[k * per_offset + SEARCH_OFFSET - INPUT_OFFSET - 1] = k > 0
    await bench.run_segment(stim, name="16qam fixed phase")
    bench.finish()

    checked = stim.valid
    theta = bench.ref.theta[checked]
    miss = wrapq(theta - expected_theta[checked][:, None, None])
    assert np.all(np.abs(miss) < 64), f"search missed the offset by up to {np.abs(miss).max()} units"

    # The refined estimate of the -45 degree offset can open on either side
    # of the quarter-turn boundary. The unwrap then carries that quarter turn
    # until a restart re-anchors it, from the beat that reaches the unwrap
    # after the restart's cycle, so a span between anchors that holds beats
    # of that offset may be turned by one quarter on each polarization.
    soft_r, soft_i = bench.last_expected
    anchors = [r - (UNWRAP_OFFSET - INPUT_OFFSET) + 1 for r in np.flatnonzero(stim.restart)]
    edges = [0] + [a for a in anchors if 0 < a < stim.n] + [stim.n]
    for first, last in zip(edges, edges[1:]):
        seg = np.zeros(stim.n, dtype=bool)
        seg[first:last] = True
        seg &= checked
        boundary = first < offsets.index(-8) * per_offset + per_offset
        for pol in range(POLS):
            args = (soft_r[seg, pol], soft_i[seg, pol], sent_r[seg, pol], sent_i[seg, pol])
            if boundary:
                hits = symbols_on_points(*args, scale)
            else:
                got_r, got_i = nearest_qam16(args[0], args[1], scale)
                hits = (got_r == args[2]) & (got_i == args[3])
            assert hits.all(), (f"beats {first} to {last - 1}, polarization {pol}: "
                                f"{int((~hits).sum())} recovered symbols off their points")


@cocotb.test()
async def test_slips(dut):
    """QPSK and 16QAM with a frequency offset and slips of both kinds. The
    symbols are cut from a continuous carrier, so the recovered
    constellation must stay on its points across every slip."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(909)
    n_cycles = 220 if bench.p > 8 else 900
    stim = Stimulus(bench.p, n_cycles, rng)
    stim.valid = rng.random(stim.n) < 0.9
    stim.freq_shift[:] = 3
    stim.random_slips(rng, 0.05)
    stim.qpsk(rng, amplitude=64, freq_turns=0.004, phase_noise_rad=0.005, noise_rms=3.0)
    exp_r, exp_i, _ = await bench.run_segment(stim, name="slips")
    bench.finish()

    skip = 120 if bench.p > 8 else 400
    quality = qpsk_quality(exp_r, exp_i, stim.valid, skip)
    dut._log.info(f"slips: {quality:.4f} of symbols within 20 degrees of a QPSK point")
    assert quality > 0.97, f"slips break the carrier phase, only {quality:.3f} on the QPSK points"


@cocotb.test()
async def test_restart_under_traffic(dut):
    """Restart pulses at random cycles, some back to back and some in gaps,
    on QPSK and 16QAM beats with a frequency offset and slips."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1010)
    n_cycles = 260 if bench.p > 8 else 800
    stim = Stimulus(bench.p, n_cycles, rng)
    stim.valid = rng.random(stim.n) < 0.85
    stim.freq_shift = stim.random_runs(rng, [2, 3, 4], 20, 80)
    stim.fmt = stim.random_runs(rng, [0, 1], 3, 60)
    stim.random_slips(rng, 0.03)
    stim.qam16(rng, scale=57, freq_turns=-0.003, phase_noise_rad=0.01, noise_rms=2.0, start_phase=0.2)
    for c in rng.choice(np.arange(5, n_cycles - 5), size=12, replace=False):
        stim.restart[c] = True
        if rng.random() < 0.3:
            stim.restart[c + 1] = True
    await bench.run_segment(stim, name="restart")
    bench.finish()


# Middle-ring points of 16QAM, in level units, that a rotation by 36.87
# degrees maps onto the other four middle-ring points
MIDDLE_RING_CLASS = ((3, -1), (1, 3), (-3, 1), (-1, -3))


def qam16_stream(rng, count, forced_every=None, forced_from=0, forced_len=8):
    """Level indices (0 to 3 for -3, -1, 1, 3) of a 16QAM symbol stream per
    polarization, with runs of forced_len symbols drawn from one class of the
    middle ring every forced_every symbols."""
    sent_r = rng.integers(0, 4, size=(POLS, count))
    sent_i = rng.integers(0, 4, size=(POLS, count))
    if forced_every:
        for start in range(forced_from, count - forced_len + 1, forced_every):
            pick = rng.integers(0, len(MIDDLE_RING_CLASS), size=(POLS, forced_len))
            for pol in range(POLS):
                for j in range(forced_len):
                    re_level, im_level = MIDDLE_RING_CLASS[pick[pol, j]]
                    sent_r[pol, start + j] = (re_level + 3) // 2
                    sent_i[pol, start + j] = (im_level + 3) // 2
    return sent_r, sent_i


def place_stream(stim, sent_r, sent_i, scale, phase_units, noise_rms, rng):
    """Puts the symbols of the stream on the valid beats, rotated by
    phase_units (2^16 per turn), one value per symbol."""
    levels = np.array([-3, -1, 1, 3]) * scale / 2
    z = (levels[sent_r] + 1j * levels[sent_i]) * np.exp(2j * np.pi * np.asarray(phase_units) / 65536)
    z = z + noise_rms * (rng.standard_normal(z.shape) + 1j * rng.standard_normal(z.shape))
    half = 1 << (Y_W - 1)
    re = np.clip(np.round(z.real), -half, half - 1).astype(np.int64)
    im = np.clip(np.round(z.imag), -half, half - 1).astype(np.int64)
    beats = np.flatnonzero(stim.valid)
    index = np.zeros(stim.n, dtype=np.int64)
    for k, c in enumerate(beats):
        stim.yr[c] = re[:, k * stim.p : (k + 1) * stim.p]
        stim.yi[c] = im[:, k * stim.p : (k + 1) * stim.p]
        index[c] = k * stim.p
    return index


def symbols_on_points(soft_r, soft_i, sent_r, sent_i, scale):
    """True per symbol where the soft value decides to the sent point, after
    the single quarter turn that fits the most symbols."""
    got_r, got_i = nearest_qam16(soft_r, soft_i, scale)
    best = None
    for turns in range(4):
        # A quarter turn of the sent point (a, b) is (-b, a) in level indices
        want_r, want_i = sent_r, sent_i
        for _ in range(turns):
            want_r, want_i = 3 - want_i, want_r
        hits = (got_r == want_r) & (got_i == want_i)
        if best is None or hits.sum() > best.sum():
            best = hits
    return best


@cocotb.test()
async def test_16qam_middle_ring_sub_blocks(dut):
    """Clean 16QAM at a phase whose 36.87-degree image falls on a test phase,
    with runs of 8 symbols from one class of the middle ring in every
    sub-block position. An 8-symbol search picks the image for those runs,
    so the estimate must come from the 16-symbol window: every sub-block at
    the test phase next to the carrier, refined to within one step of the
    rotation table (64 units) of the carrier, and every symbol on its
    point."""
    bench = Bench(dut)
    await bench.start()
    if not bench.en_16qam:
        dut._log.info("build without 16QAM: the search is absent")
        return
    rng = np.random.default_rng(1111)
    scale = 57
    carrier = 1593
    stim = Stimulus(bench.p, 40 if bench.p > 8 else 400, rng)
    stim.freq_en[:] = False
    stim.fmt[:] = FMT_16QAM
    stim.qam_scale[:] = scale
    stim.first[:] = False
    stim.first[0] = True
    count = stim.n * bench.p
    sent_r, sent_i = qam16_stream(rng, count, forced_every=40, forced_from=16)
    place_stream(stim, sent_r, sent_i, scale, carrier, 0.0, rng)
    exp_r, exp_i, _ = await bench.run_segment(stim, name="16qam middle ring")
    bench.finish()

    theta = bench.ref.theta[stim.valid]
    wrong = np.argwhere(np.abs(wrapq(theta - carrier)) >= 64)
    assert wrong.size == 0, f"{len(wrong)} sub-block estimates off {carrier}, first at {wrong[0]}"
    soft_r = np.concatenate([exp_r[c] for c in range(stim.n)], axis=1)
    soft_i = np.concatenate([exp_i[c] for c in range(stim.n)], axis=1)
    got_r, got_i = nearest_qam16(soft_r, soft_i, scale)
    assert np.array_equal(got_r, sent_r) and np.array_equal(got_i, sent_i), (
        "recovered 16QAM symbols are off their points"
    )


@cocotb.test()
async def test_16qam_residual_frequency_and_gap(dut):
    """16QAM with a residual frequency that the search alone follows (the NCO
    is off), across many quarter turns of the search range, and a gap after
    which the carrier has stepped by 26 degrees. Every symbol must stay on its
    point but for the first 16 symbols after the gap, in which the window
    fills again."""
    bench = Bench(dut)
    await bench.start()
    if not bench.en_16qam:
        dut._log.info("build without 16QAM: the search is absent")
        return
    rng = np.random.default_rng(1212)
    scale = 57
    n_cycles = 120 if bench.p > 8 else 900
    stim = Stimulus(bench.p, n_cycles, rng)
    stim.freq_en[:] = False
    stim.fmt[:] = FMT_16QAM
    stim.qam_scale[:] = scale
    gap_at = int(n_cycles * 0.6)
    stim.valid[gap_at : gap_at + 25] = False
    stim.first = stim.valid & ~np.concatenate(([False], stim.valid[:-1]))
    stim.first[0] = True

    beats = int(stim.valid.sum())
    count = beats * bench.p
    sent_r, sent_i = qam16_stream(rng, count)
    after_gap = int(stim.valid[:gap_at].sum()) * bench.p
    per_symbol = 0.0015 * 65536
    phase = 0.4 / (2 * np.pi) * 65536 + per_symbol * np.arange(count)
    phase[after_gap:] += 0.45 / (2 * np.pi) * 65536
    place_stream(stim, sent_r, sent_i, scale, phase, 1.0, rng)
    exp_r, exp_i, _ = await bench.run_segment(stim, name="16qam residual frequency")
    bench.finish()

    valid_beats = np.flatnonzero(stim.valid)
    soft_r = np.concatenate([exp_r[c] for c in valid_beats], axis=1)
    soft_i = np.concatenate([exp_i[c] for c in valid_beats], axis=1)
    hits = symbols_on_points(soft_r, soft_i, sent_r, sent_i, scale)
    checked = np.ones(count, dtype=bool)
    checked[:SEARCH_SPAN] = False
    checked[after_gap : after_gap + SEARCH_SPAN] = False
    missed = np.flatnonzero(checked[None, :] & ~hits)
    dut._log.info(f"16qam residual frequency: {missed.size} symbols off their points")
    assert missed.size == 0, f"{missed.size} symbols off their points, first at symbol {missed[0] % count}"
