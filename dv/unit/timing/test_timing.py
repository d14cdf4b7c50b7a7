# =============================================================================
# test_timing.py : Gardner detector and loop filter against a Python model
# =============================================================================

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from timing_ref import LANES, RaisedCosineSource, TimingModel

SAMPLE_W = 8
TED_W = 16
CONFIG_OFFSET = 5
WORD_LATENCY = 9
INTEG_LATENCY = 7


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * i) for i, v in enumerate(values))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Bench:
    """Drives one beat per cycle and checks every output cycle by cycle.

    A beat presented in cycle c uses the configuration of cycle
    c + CONFIG_OFFSET, its word is seen in cycle c + WORD_LATENCY and its
    integrator from cycle c + INTEG_LATENCY.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = int(dut.SYMS_PER_CLK.value)
        self.s = 2 * self.p
        self.model = TimingModel(self.p)
        self.cycle = 0
        self.config = {}
        self.pending = []
        self.words = {}
        self.integ_updates = []
        self.integ_seen = 0
        self.word_seen = 0
        self.words_checked = 0
        self.ted_en = 0
        self.kp_shift = 16
        self.ki_shift = 8

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tag_valid.value = 0
        dut.tag_rest.value = 0
        dut.samples.value = 0
        dut.ted_en.value = 0
        dut.kp_shift.value = 0
        dut.ki_shift.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.tick(None, rst_n=0)

    def random_lanes(self):
        if self.rng.random() < 0.2:
            edges = [-128, 127, 0, -1, 1]
            return [[self.rng.choice(edges) for _ in range(self.s)] for _ in range(LANES)]
        return [[self.rng.randrange(-128, 128) for _ in range(self.s)] for _ in range(LANES)]

    def settle(self):
        """Run the model for every beat whose configuration cycle has passed."""
        while self.pending and self.pending[0][0] + CONFIG_OFFSET <= self.cycle:
            cycle, lanes = self.pending.pop(0)
            ted_en, kp, ki = self.config[cycle + CONFIG_OFFSET]
            word = self.model.beat(lanes, ted_en, kp, ki)
            self.words[cycle + WORD_LATENCY] = word
            self.integ_updates.append((cycle + INTEG_LATENCY, self.model.integ))

    async def tick(self, lanes, rst_n=1):
        dut = self.dut
        await RisingEdge(dut.clk)
        if not rst_n and int(dut.rst_n.value):
            await Timer(2, unit="ns")
        dut.rst_n.value = rst_n
        valid = lanes is not None and rst_n
        shown = lanes if lanes is not None else self.random_lanes()
        dut.tag_valid.value = int(bool(valid))
        dut.tag_rest.value = self.rng.getrandbits(len(dut.tag_rest))
        dut.samples.value = pack([v for lane in shown for v in lane], SAMPLE_W)
        dut.ted_en.value = self.ted_en
        dut.kp_shift.value = self.kp_shift
        dut.ki_shift.value = self.ki_shift
        self.config[self.cycle] = (self.ted_en, self.kp_shift, self.ki_shift)

        await FallingEdge(dut.clk)
        if not rst_n:
            self.model.reset()
            self.pending = []
            self.words = {}
            self.integ_updates = []
            self.integ_seen = 0
            self.word_seen = 0
        elif valid:
            self.pending.append((self.cycle, lanes))
        self.settle()

        # Word and valid
        expected = self.words.pop(self.cycle, None)
        ted_valid = int(dut.ted_valid.value)
        ted = signed(int(dut.ted.value), TED_W)
        assert ted_valid == int(expected is not None and rst_n == 1), (
            f"cycle {self.cycle}: ted_valid {ted_valid}")
        if expected is not None and rst_n:
            assert ted == expected, f"cycle {self.cycle}: ted {ted} expected {expected}"
            self.word_seen = expected
            self.words_checked += 1
        elif rst_n:
            assert ted == self.word_seen, f"cycle {self.cycle}: ted {ted} not held"

        # Integrator
        while self.integ_updates and self.integ_updates[0][0] <= self.cycle:
            self.integ_seen = self.integ_updates.pop(0)[1]
        if rst_n:
            integ = signed(int(dut.integ.value), 32)
            assert integ == self.integ_seen, (
                f"cycle {self.cycle}: integrator {integ} expected {self.integ_seen}")
        self.cycle += 1
        return ted if ted_valid else None

    async def drain(self):
        for _ in range(WORD_LATENCY + 2):
            await self.tick(None)


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    dut._log.info(f"P = {bench.p}")
    await bench.start()
    return bench


@cocotb.test()
async def test_random_with_gaps(dut):
    """Random samples, gaps and loop settings, bit-exact, with saturation."""
    bench = await make_bench(dut, 21)
    rng = bench.rng
    beats = 1500 if bench.p <= 8 else 500
    for _ in range(beats):
        if rng.random() < 0.1:
            bench.ted_en = rng.getrandbits(1)
            bench.kp_shift = rng.randrange(32)
            bench.ki_shift = rng.choice([0, 1, 2, rng.randrange(32), 31])
        choice = rng.random()
        if choice < 0.03:
            for _ in range(rng.randrange(5, 30)):
                await bench.tick(None)
        elif choice < 0.25:
            await bench.tick(None)
        else:
            await bench.tick(bench.random_lanes())
    await bench.drain()
    assert bench.words_checked > beats // 2


@cocotb.test()
async def test_integrator_saturates(dut):
    """Full-scale samples with the largest gains drive both limits."""
    bench = await make_bench(dut, 22)
    bench.ted_en = 1
    bench.kp_shift = 0
    bench.ki_shift = 0
    s = bench.s
    # Every product of these patterns has the same sign and full size
    up = [[(-128, 127, 127, -128)[i % 4] for i in range(s)] for _ in range(LANES)]
    down = [[(-128, -128, 127, 127)[i % 4] for i in range(s)] for _ in range(LANES)]
    for _ in range(40):
        await bench.tick(up)
    assert bench.model.integ == (1 << 31) - 1
    assert bench.model.word == (1 << 15) - 1
    for _ in range(40):
        await bench.tick(down)
    assert bench.model.integ == -(1 << 31)
    assert bench.model.word == -(1 << 15)
    await bench.drain()


@cocotb.test()
async def test_open_loop_holds(dut):
    """TED_EN = 0 drives zero words and holds the integrator."""
    bench = await make_bench(dut, 23)
    bench.ted_en = 1
    bench.kp_shift = 16
    bench.ki_shift = 4
    for _ in range(30):
        await bench.tick(bench.random_lanes())
    held = bench.model.integ
    bench.ted_en = 0
    for _ in range(WORD_LATENCY):
        await bench.tick(bench.random_lanes())
    mark = bench.cycle
    words = []
    for _ in range(40):
        word = await bench.tick(bench.random_lanes())
        if word is not None:
            words.append(word)
    assert bench.model.integ != 0
    assert words and all(w == 0 for w in words[CONFIG_OFFSET:]), words
    assert bench.model.integ == held
    assert bench.cycle > mark
    await bench.drain()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await make_bench(dut, 24)
    bench.ted_en = 1
    bench.kp_shift = 12
    bench.ki_shift = 6
    for _ in range(25):
        await bench.tick(bench.random_lanes())
    for _ in range(3):
        await bench.tick(bench.random_lanes(), rst_n=0)
    for _ in range(25):
        await bench.tick(bench.random_lanes())
    await bench.drain()


@cocotb.test()
async def test_offset_sign(dut):
    """A known sampling delay gives a detector output of its own sign."""
    bench = await make_bench(dut, 25)
    source = RaisedCosineSource(np.random.default_rng(5), 200 * bench.p + 64)
    bench.ted_en = 1
    bench.kp_shift = 0
    bench.ki_shift = 31
    beats = 60
    for delay, sign in ((0.25, 1), (-0.25, -1)):
        words = []
        first = 0
        for b in range(beats):
            lanes = source.samples(first + b * bench.s, bench.s, delay)
            word = await bench.tick(lanes)
            if word is not None:
                words.append(word)
        await bench.drain()
        mean = sum(words[5:]) / len(words[5:])
        dut._log.info(f"delay {delay:+.2f} sample: mean word {mean:.1f}")
        assert mean * sign > 50, f"delay {delay}: mean word {mean}"


@cocotb.test()
async def test_closed_loop(dut):
    """A synthesizer model steered by the word pulls a delayed, drifting
    sampling phase to the symbol centers, and drifts away in open loop."""
    bench = await make_bench(dut, 26)
    rng = np.random.default_rng(6)
    beats = 700 if bench.p <= 8 else 450
    source = RaisedCosineSource(rng, (beats + 20) * bench.p + 64)
    volts_per_word = 2e-5
    drift = 2e-4

    async def run(ted_en, delay):
        bench.ted_en = ted_en
        bench.kp_shift = 0
        bench.ki_shift = 8
        trace = []
        for b in range(beats):
            lanes = source.samples(b * bench.s, bench.s, delay)
            word = await bench.tick(lanes)
            delay += drift
            if word is not None:
                delay -= volts_per_word * word
            trace.append(delay)
        await bench.drain()
        return trace

    closed = await run(1, 0.4)
    tail = closed[-100:]
    dut._log.info(f"closed loop: start 0.4, final mean {np.mean(tail):+.4f}, "
                  f"spread {np.std(tail):.4f} sample, word {bench.word_seen}")
    assert abs(np.mean(tail)) < 0.05
    assert np.std(tail) < 0.05

    opened = await run(0, 0.0)
    dut._log.info(f"open loop: final delay {opened[-1]:+.4f} sample")
    assert abs(opened[-1] - drift * beats) < 1e-9
