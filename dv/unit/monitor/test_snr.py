# =============================================================================
# test_snr.py : SNR estimate against a Python model of the specification
# =============================================================================

import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from snr_ref import POLS, QAM16, QPSK, SnrModel, beat_sums, lg

SOFT_W = 8
SCALE_OFFSET = 1
LOG2_OFFSET = 6
UPDATE_LATENCY = 46
# The 16QAM beat sums of the beat presented in cycle c leave in cycle c + 6
BEAT_LATENCY = 6
ACCURACY_DB = 0.1


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * i) for i, v in enumerate(values))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Bench:
    """A beat presented in cycle c takes QAM_SCALE from cycle c + 1 and, when
    it opens a window, SNR_LOG2 from cycle c + 6. The value of a window
    closed by the beat of cycle c is seen from cycle c + 46."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = int(dut.SYMS_PER_CLK.value)
        self.en_16qam = bool(int(dut.EN_16QAM.value))
        self.model = SnrModel(self.p, self.en_16qam)
        self.cycle = 0
        self.config = {}
        self.pending = []
        self.updates = {}
        self.expected = (0, 0, 0)
        self.windows = []
        self.scale = 57
        self.snr_log2 = 6
        self.beat_out = {}
        self.beats_checked = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tag_valid.value = 0
        dut.tag_fmt.value = 0
        dut.soft_re.value = 0
        dut.soft_im.value = 0
        dut.qam_scale.value = 0
        dut.snr_log2.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.tick(None, rst_n=0)

    def random_beat(self):
        edges = [-128, 127, 0, -1, 1, self.scale, -self.scale, self.scale - 1]
        def value():
            if self.rng.random() < 0.2:
                return max(-128, min(127, self.rng.choice(edges)))
            return self.rng.randrange(-128, 128)
        return [[(value(), value()) for _ in range(self.p)] for _ in range(POLS)]

    def settle(self):
        while self.pending and self.pending[0][0] + LOG2_OFFSET <= self.cycle:
            cycle, symbols, fmt = self.pending.pop(0)
            scale = self.config[cycle + SCALE_OFFSET][0]
            snr_log2 = self.config[cycle + LOG2_OFFSET][1]
            result = self.model.beat(symbols, fmt, scale, snr_log2)
            if result is not None:
                self.updates[cycle + UPDATE_LATENCY] = result

    async def tick(self, symbols, fmt=QPSK, rst_n=1):
        dut = self.dut
        await RisingEdge(dut.clk)
        if not rst_n and int(dut.rst_n.value):
            await Timer(2, unit="ns")
        dut.rst_n.value = rst_n
        valid = symbols is not None and rst_n
        shown = symbols if symbols is not None else self.random_beat()
        flat = [s for pol in shown for s in pol]
        dut.soft_re.value = pack([s[0] for s in flat], SOFT_W)
        dut.soft_im.value = pack([s[1] for s in flat], SOFT_W)
        dut.tag_valid.value = int(bool(valid))
        dut.tag_fmt.value = fmt if symbols is not None else self.rng.getrandbits(1)
        dut.qam_scale.value = self.scale
        dut.snr_log2.value = self.snr_log2
        self.config[self.cycle] = (self.scale, self.snr_log2)

        await FallingEdge(dut.clk)
        if not rst_n:
            self.model.reset()
            self.pending = []
            self.updates = {}
            self.expected = (0, 0, 0)
            self.beat_out = {}
        elif valid:
            self.pending.append((self.cycle, symbols, fmt))
            self.beat_out[self.cycle + BEAT_LATENCY] = (self.cycle, symbols)
        self.settle()
        if rst_n:
            self.check_beat_sums()

        update = self.updates.pop(self.cycle, None)
        if update is not None:
            values, exact = update
            self.expected = (values[0], values[1], 1)
            self.windows.append(update)
        if rst_n:
            seen = (signed(int(dut.snr_x.value), 16), signed(int(dut.snr_y.value), 16),
                    int(dut.snr_valid.value))
            assert seen == self.expected, (
                f"cycle {self.cycle}: snr {seen} expected {self.expected}")
        self.cycle += 1

    def check_beat_sums(self):
        """D_b and E_b of each polarization with the beat valid, from the beat
        presented six cycles earlier at the QAM_SCALE of the cycle after it.
        A build without 16QAM keeps the valid low."""
        dut = self.dut
        beat = self.beat_out.pop(self.cycle, None)
        valid = int(dut.qam_valid.value)
        if not self.en_16qam:
            assert valid == 0, f"cycle {self.cycle}: 16QAM beat sums in a build without 16QAM"
            return
        assert valid == int(beat is not None), f"cycle {self.cycle}: beat valid {valid}"
        if beat is None:
            return
        cycle, symbols = beat
        scale = self.config[cycle + SCALE_OFFSET][0]
        expected = [beat_sums(symbols[pol], scale)[2:] for pol in range(POLS)]
        seen = [(int(dut.qam_dec_x.value), int(dut.qam_err_x.value)),
                (int(dut.qam_dec_y.value), int(dut.qam_err_y.value))]
        assert seen == [tuple(e) for e in expected], (
            f"cycle {self.cycle}: beat sums (D, E) {seen} expected {expected}")
        self.beats_checked += 1

    async def drain(self):
        for _ in range(UPDATE_LATENCY + LOG2_OFFSET + 2):
            await self.tick(None)


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    dut._log.info(f"P = {bench.p}, EN_16QAM = {int(bench.en_16qam)}")
    await bench.start()
    return bench


def noisy_qpsk(rng, p, amplitude, snr_db):
    """Soft symbols of both polarizations at a given symbol SNR."""
    sigma = amplitude * math.sqrt(2) / math.sqrt(2 * 10 ** (snr_db / 10))
    points = rng.choice([-amplitude, amplitude], size=(POLS, p, 2))
    noisy = np.clip(np.round(points + rng.normal(0, sigma, size=points.shape)), -128, 127)
    return [[(int(noisy[pol, n, 0]), int(noisy[pol, n, 1])) for n in range(p)]
            for pol in range(POLS)]


def noisy_16qam(rng, p, scale, snr_db):
    levels = np.array([-1.5, -0.5, 0.5, 1.5]) * scale
    power = 2 * np.mean(levels ** 2)
    sigma = math.sqrt(power / 10 ** (snr_db / 10) / 2)
    points = rng.choice(levels, size=(POLS, p, 2))
    noisy = np.clip(np.round(points + rng.normal(0, sigma, size=points.shape)), -128, 127)
    return [[(int(noisy[pol, n, 0]), int(noisy[pol, n, 1])) for n in range(p)]
            for pol in range(POLS)]


@cocotb.test()
async def test_random_with_gaps(dut):
    """Random symbols, formats, scales and window lengths, bit-exact."""
    bench = await make_bench(dut, 31)
    rng = bench.rng
    beats = 700 if bench.p <= 8 else 300
    for _ in range(beats):
        if rng.random() < 0.02:
            bench.snr_log2 = rng.choice([0, 3, 5, 6, 7])
        bench.scale = rng.choice([0, 1, 40, 57, 127, 128, 255, rng.randrange(256)])
        choice = rng.random()
        if choice < 0.03:
            for _ in range(rng.randrange(5, 60)):
                await bench.tick(None)
        elif choice < 0.3:
            await bench.tick(None)
        else:
            await bench.tick(bench.random_beat(), fmt=rng.getrandbits(1))
    await bench.drain()
    assert len(bench.windows) >= 2
    assert bench.beats_checked >= (100 if bench.en_16qam else 0)


@cocotb.test()
async def test_noisy_qpsk_accuracy(dut):
    """Noisy QPSK, 12 dB and around it: bit-exact, and within the stated
    accuracy of the exact ratio of the same sums."""
    bench = await make_bench(dut, 32)
    rng = np.random.default_rng(33)
    bench.snr_log2 = 6
    worst = 0.0
    for snr_db in (12.0, 6.0, 18.0, 24.0):
        for _ in range(64):
            await bench.tick(noisy_qpsk(rng, bench.p, 40.0, snr_db))
        await bench.drain()
        values, exact = bench.windows[-1]
        for pol in range(POLS):
            error = abs(values[pol] / 256 - exact[pol])
            worst = max(worst, error)
            dut._log.info(f"QPSK {snr_db:4.1f} dB channel, pol {pol}: estimate "
                          f"{values[pol] / 256:7.3f} dB, exact {exact[pol]:7.3f} dB")
    dut._log.info(f"largest difference from the exact ratio: {worst:.4f} dB")
    assert worst < ACCURACY_DB


@cocotb.test()
async def test_noisy_16qam_accuracy(dut):
    bench = await make_bench(dut, 34)
    if not bench.en_16qam:
        dut._log.info("build without 16QAM: 16QAM beats are measured as QPSK")
    rng = np.random.default_rng(35)
    bench.snr_log2 = 6
    bench.scale = 40
    worst = 0.0
    for snr_db in (16.0, 22.0):
        for _ in range(64):
            await bench.tick(noisy_16qam(rng, bench.p, 40, snr_db), fmt=QAM16)
        await bench.drain()
        values, exact = bench.windows[-1]
        for pol in range(POLS):
            worst = max(worst, abs(values[pol] / 256 - exact[pol]))
            dut._log.info(f"16QAM {snr_db:4.1f} dB channel, pol {pol}: estimate "
                          f"{values[pol] / 256:7.3f} dB, exact {exact[pol]:7.3f} dB")
    assert worst < ACCURACY_DB


@cocotb.test()
async def test_limits(dut):
    """All-zero symbols read the minimum, noise-free QPSK the maximum."""
    bench = await make_bench(dut, 36)
    bench.snr_log2 = 6
    zero = [[(0, 0)] * bench.p for _ in range(POLS)]
    for _ in range(64):
        await bench.tick(zero)
    await bench.drain()
    assert bench.expected[:2] == (-32768, -32768)
    clean = [[(40, -40)] * bench.p, [(-127, 127)] * bench.p]
    for _ in range(64):
        await bench.tick(clean)
    await bench.drain()
    assert bench.expected[:2] == (32767, 32767)


@cocotb.test()
async def test_window_length_and_reset(dut):
    """A longer window, a length change inside a window, and a reset in the
    middle of one."""
    bench = await make_bench(dut, 37)
    rng = np.random.default_rng(38)
    bench.snr_log2 = 7
    for b in range(200):
        if b == 20:
            bench.snr_log2 = 6
        await bench.tick(noisy_qpsk(rng, bench.p, 30.0, 10.0))
    for _ in range(3):
        await bench.tick(noisy_qpsk(rng, bench.p, 30.0, 10.0), rst_n=0)
    for _ in range(70):
        await bench.tick(noisy_qpsk(rng, bench.p, 30.0, 10.0))
    await bench.drain()
    assert len(bench.windows) >= 2


@cocotb.test()
async def test_table_accuracy(dut):
    """The model's conversion reads 10 log10 X within 0.0086 dB for values
    across the whole range, so a ratio is within 0.02 dB."""
    rng = random.Random(39)
    worst = 0.0
    for _ in range(20000):
        x = rng.randrange(1, 1 << rng.randrange(1, 61))
        worst = max(worst, abs(lg(x) / 65536 - 10 * math.log10(x)))
    dut._log.info(f"largest logarithm error {worst:.5f} dB")
    assert worst < 0.0086
