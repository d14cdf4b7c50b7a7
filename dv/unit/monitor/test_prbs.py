# =============================================================================
# test_prbs.py : PRBS checker against a Python model of the specification
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from prbs_ref import (COUNT_MAX, POLS, QAM16, QPSK, PrbsModel, PrbsSource,
                      symbols_from_stream)

BITS_W = 4
TAG_LEAD = 3
UPDATE_DELAY = 3


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * i) for i, v in enumerate(values))


class Bench:
    """A beat checked in cycle c has its tag in cycle c - 3 and its bits on
    the input in cycle c - 1, and its counter and sync update at the end of
    cycle c + 3."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = int(dut.SYMS_PER_CLK.value)
        self.enabled = bool(int(dut.EN_PRBS.value))
        self.model = PrbsModel()
        self.cycle = 0
        self.queue = [None] * TAG_LEAD
        self.updates = {}
        self.count = [0, 0]
        self.sync = [0, 0]
        self.event = 0
        self.events = 0
        self.poly = 3
        self.invert = 0
        self.sources = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tag_valid.value = 0
        dut.tag_fmt.value = 0
        dut.bits_valid.value = 0
        dut.bits.value = 0
        dut.poly.value = 0
        dut.invert.value = 0
        dut.clear.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.tick(None, rst_n=0)

    def random_beat(self):
        return [[self.rng.randrange(16) for _ in range(self.p)] for _ in range(POLS)]

    def prbs_beat(self, fmt, errors=0):
        """The next beat of one PRBS stream per polarization, with bit errors
        flipped at random positions."""
        width = 4 if fmt == QAM16 else 2
        beat = []
        flipped = 0
        for pol in range(POLS):
            bits = self.sources[pol].bits(width * self.p)
            for _ in range(errors if pol == 0 else 0):
                k = self.rng.randrange(len(bits))
                bits[k] ^= 1
                flipped += 1
            beat.append(symbols_from_stream(bits, fmt))
        return beat

    def new_sources(self, poly, invert=0):
        self.sources = [PrbsSource(poly, seed=self.rng.getrandbits(31), invert=invert)
                        for _ in range(POLS)]

    async def tick(self, beat, fmt=QPSK, rst_n=1, clear=(0, 0)):
        dut = self.dut
        await RisingEdge(dut.clk)
        if not rst_n and int(dut.rst_n.value):
            await Timer(2, unit="ns")
        dut.rst_n.value = rst_n

        # The tag leads the check by three cycles and the input bits by two
        self.queue.append((beat, fmt) if beat is not None and rst_n else None)
        current = self.queue.pop(0)
        arriving = self.queue[0]
        upcoming = self.queue[-1]
        dut.tag_valid.value = int(upcoming is not None)
        dut.tag_fmt.value = upcoming[1] if upcoming else self.rng.getrandbits(1)
        dut.bits_valid.value = int(arriving is not None)
        shown = arriving[0] if arriving else self.random_beat()
        dut.bits.value = pack([v for pol in shown for v in pol], BITS_W)
        dut.poly.value = self.poly
        dut.invert.value = self.invert
        dut.clear.value = clear[0] | (clear[1] << 1)

        await FallingEdge(dut.clk)
        if not rst_n:
            self.model.reset()
            self.queue = [None] * TAG_LEAD
            self.updates = {}
            self.count = [0, 0]
            self.sync = [0, 0]
            self.event = 0
        else:
            seen = ([int(dut.count_x.value), int(dut.count_y.value)],
                    [int(dut.sync.value) & 1, int(dut.sync.value) >> 1],
                    int(dut.error_event.value))
            expected = (self.count, self.sync, self.event)
            if not self.enabled:
                expected = ([0, 0], [0, 0], 0)
            assert seen == expected, f"cycle {self.cycle}: {seen} expected {expected}"

            if current is not None:
                added = self.model.beat(current[0], current[1], self.poly, self.invert)
                self.updates[self.cycle + UPDATE_DELAY] = (
                    added, [int(s) for s in self.model.sync])

            # Counter, sync and event of the next cycle
            update = self.updates.pop(self.cycle, None)
            self.event = 0
            for pol in range(POLS):
                if update is not None:
                    added = update[0][pol]
                    if clear[pol]:
                        self.count[pol] = added
                    else:
                        self.count[pol] = min(COUNT_MAX, self.count[pol] + added)
                    self.sync[pol] = update[1][pol]
                    if added:
                        self.event = 1
                elif clear[pol]:
                    self.count[pol] = 0
            self.events += self.event
        self.cycle += 1

    async def drain(self):
        for _ in range(TAG_LEAD + UPDATE_DELAY + 2):
            await self.tick(None)


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    dut._log.info(f"P = {bench.p}, EN_PRBS = {int(bench.enabled)}")
    await bench.start()
    return bench


@cocotb.test()
async def test_sync_errors_and_loss(dut):
    """PRBS31 on QPSK: sync, single bit errors counted three times each,
    gaps inside the stream, loss of sync on random data, and resync."""
    bench = await make_bench(dut, 41)
    bench.poly = 3
    bench.new_sources(3)
    for _ in range(40):
        await bench.tick(bench.prbs_beat(QPSK))
    assert bench.model.sync == [True, True] or not bench.enabled
    await bench.drain()
    base = list(bench.count)

    injected = 0
    for b in range(60):
        if b % 7 == 3:
            for _ in range(bench.rng.randrange(1, 12)):
                await bench.tick(None)
        errors = 1 if b % 5 == 0 and b < 50 else 0
        injected += errors
        await bench.tick(bench.prbs_beat(QPSK, errors))
    await bench.drain()
    if bench.enabled:
        assert bench.count[0] - base[0] == 3 * injected, (bench.count, injected)
        assert bench.count[1] == base[1]
        assert bench.events >= injected // 2

    # Random data ends the sync after four bad beats
    for _ in range(20):
        await bench.tick(bench.random_beat())
    await bench.drain()
    assert bench.model.sync == [False, False]

    bench.new_sources(3)
    for _ in range(40):
        await bench.tick(bench.prbs_beat(QPSK))
    await bench.drain()
    assert bench.model.sync == [True, True]


@cocotb.test()
async def test_patterns_and_formats(dut):
    """Every polynomial, plain and inverted, on both formats."""
    bench = await make_bench(dut, 42)
    for poly in range(4):
        for invert in (0, 1):
            for fmt in (QPSK, QAM16):
                bench.poly = poly
                bench.invert = invert
                bench.new_sources(poly, invert)
                for b in range(30):
                    await bench.tick(bench.prbs_beat(fmt, 1 if b == 25 else 0), fmt=fmt)
                await bench.drain()
                assert bench.model.sync == [True, True], (poly, invert, fmt)
                # The next pattern starts from a loss of sync
                for _ in range(12):
                    await bench.tick(bench.random_beat(), fmt=fmt)
                await bench.drain()


@cocotb.test()
async def test_random_with_clears(dut):
    """Random mixtures of PRBS, errors, format changes, gaps and counter
    clears, some meeting an increment."""
    bench = await make_bench(dut, 43)
    rng = bench.rng
    bench.new_sources(bench.poly)
    fmt = QPSK
    beats = 1500 if bench.p <= 8 else 500
    for _ in range(beats):
        if rng.random() < 0.01:
            fmt = rng.getrandbits(1)
        if rng.random() < 0.005:
            bench.poly = rng.randrange(4)
            bench.new_sources(bench.poly)
        clear = (int(rng.random() < 0.05), int(rng.random() < 0.05))
        choice = rng.random()
        if choice < 0.15:
            await bench.tick(None, clear=clear)
        elif choice < 0.18:
            await bench.tick(bench.random_beat(), fmt=fmt, clear=clear)
        else:
            errors = rng.choice([0, 0, 0, 0, 1, 2, 3 * bench.p])
            await bench.tick(bench.prbs_beat(fmt, errors), fmt=fmt, clear=clear)
    await bench.drain()
    dut._log.info(f"counts {bench.count}, events {bench.events}")
    assert bench.events > 0 or not bench.enabled


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await make_bench(dut, 44)
    bench.new_sources(3)
    for b in range(30):
        await bench.tick(bench.prbs_beat(QPSK, 1 if b > 20 else 0))
    for _ in range(2):
        await bench.tick(bench.prbs_beat(QPSK), rst_n=0)
    assert bench.count == [0, 0]
    for _ in range(30):
        await bench.tick(bench.prbs_beat(QPSK))
    await bench.drain()
