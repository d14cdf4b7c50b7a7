# =============================================================================
# test_decision.py : slicer and differential decoder against a Python model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

POLS = 2
SOFT_W = 8
BITS_W = 4
LATENCY = 3

# Hard bits of the quadrant difference q = 0, 1, 2, 3
GRAY = [0b00, 0b01, 0b11, 0b10]
EDGE_VALUES = [0, -1, 1, -128, 127]


def quadrant(re_part, im_part):
    if re_part >= 0 and im_part >= 0:
        return 0
    if re_part < 0 and im_part >= 0:
        return 1
    if re_part < 0 and im_part < 0:
        return 2
    return 3


class DecisionModel:
    """Slicer and differential decoder, one valid beat at a time."""

    def __init__(self, p):
        self.p = p
        self.last = [0] * POLS

    def reset(self):
        self.last = [0] * POLS

    def decide(self, symbols):
        """symbols[pol][n] = (re, im); returns bits[pol][n]."""
        bits = []
        for pol in range(POLS):
            quads = [quadrant(*s) for s in symbols[pol]]
            previous = [self.last[pol]] + quads[:-1]
            bits.append([GRAY[(q - q_prev) % 4] for q, q_prev in zip(quads, previous)])
            self.last[pol] = quads[-1]
        return bits


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * i) for i, v in enumerate(values))


def unpack(word, width, count, signed=False):
    values = []
    for i in range(count):
        v = (word >> (width * i)) & ((1 << width) - 1)
        if signed and v >> (width - 1):
            v -= 1 << width
        values.append(v)
    return values


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = int(dut.SYMS_PER_CLK.value)
        self.model = DecisionModel(self.p)
        self.pipe = [None] * LATENCY
        self.cycle = 0
        self.beats = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tag_valid.value = 0
        dut.tag_rest.value = 0
        dut.soft_re.value = 0
        dut.soft_im.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.tick(None, rst_n=0)

    def random_symbol(self):
        if self.rng.random() < 0.15:
            return self.rng.choice(EDGE_VALUES), self.rng.choice(EDGE_VALUES)
        return self.rng.randrange(-128, 128), self.rng.randrange(-128, 128)

    def random_beat(self):
        return [[self.random_symbol() for _ in range(self.p)] for _ in range(POLS)]

    async def drive_reset(self, rst_n):
        # Reset is asserted a little after the edge, to keep the simulator's
        # asynchronous reset out of the time step of the clock edge
        if not rst_n and int(self.dut.rst_n.value):
            await Timer(2, unit="ns")
        self.dut.rst_n.value = rst_n

    async def tick(self, beat, rst_n=1, valid=None):
        """Present one beat (None for a gap) and check the output of the cycle."""
        dut = self.dut
        valid = int(beat is not None) if valid is None else valid
        if beat is None:
            beat = self.random_beat()
        await RisingEdge(dut.clk)
        await self.drive_reset(rst_n)
        dut.tag_valid.value = valid
        dut.tag_rest.value = self.rng.getrandbits(len(dut.tag_rest))
        flat = [s for pol in beat for s in pol]
        dut.soft_re.value = pack([s[0] for s in flat], SOFT_W)
        dut.soft_im.value = pack([s[1] for s in flat], SOFT_W)

        await FallingEdge(dut.clk)
        if not rst_n:
            self.model.reset()
            self.pipe = [None] * LATENCY
        expected = self.pipe.pop(0)
        out_valid = int(dut.out_valid.value)
        assert out_valid == int(expected is not None), (
            f"cycle {self.cycle}: out_valid {out_valid}")
        if expected is not None:
            symbols, bits = expected
            count = POLS * self.p
            out_re = unpack(int(dut.out_re.value), SOFT_W, count, signed=True)
            out_im = unpack(int(dut.out_im.value), SOFT_W, count, signed=True)
            out_bits = unpack(int(dut.out_bits.value), BITS_W, count)
            flat_symbols = [s for pol in symbols for s in pol]
            flat_bits = [b for pol in bits for b in pol]
            assert list(zip(out_re, out_im)) == flat_symbols, f"cycle {self.cycle}: soft"
            assert out_bits == flat_bits, (
                f"cycle {self.cycle}: bits {out_bits} expected {flat_bits}")
            self.beats += 1

        if rst_n and valid:
            self.pipe.append((beat, self.model.decide(beat)))
        else:
            self.pipe.append(None)
        self.cycle += 1


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    dut._log.info(f"P = {bench.p}")
    await bench.start()
    return bench


@cocotb.test()
async def test_directed_quadrants(dut):
    bench = await make_bench(dut, 11)
    p = bench.p

    # Walk the quadrants forward, back and across the beat boundary
    points = [(5, 5), (-5, 5), (-5, -5), (5, -5)]
    sequence = [0, 1, 2, 3, 0, 3, 2, 1, 0, 2, 0, 2, 1, 3, 1, 3]
    stream = [points[sequence[i % len(sequence)]] for i in range(4 * p)]
    for b in range(4):
        beat = [stream[b * p:(b + 1) * p], stream[b * p:(b + 1) * p][::-1]]
        await bench.tick(beat)
    for _ in range(LATENCY + 1):
        await bench.tick(None)

    # Sign edges: zero counts as non-negative
    edge = [(0, 0), (-1, 0), (-1, -1), (0, -1), (-128, 127), (127, -128), (0, 0)]
    beat = [[edge[n % len(edge)] for n in range(p)] for _ in range(POLS)]
    await bench.tick(beat)
    for _ in range(LATENCY + 1):
        await bench.tick(None)
    assert bench.beats == 5


@cocotb.test()
async def test_random_with_gaps(dut):
    bench = await make_bench(dut, 12)
    rng = bench.rng
    cycles = 3000 if bench.p <= 8 else 800
    for _ in range(cycles):
        state = rng.random()
        if state < 0.05:
            # A long gap holds the decoder state
            for _ in range(rng.randrange(5, 40)):
                await bench.tick(None)
        elif state < 0.35:
            await bench.tick(None)
        else:
            await bench.tick(bench.random_beat())
    for _ in range(LATENCY + 1):
        await bench.tick(None)
    assert bench.beats > cycles // 2


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await make_bench(dut, 13)
    rng = bench.rng
    for _ in range(4):
        for _ in range(rng.randrange(5, 50)):
            await bench.tick(bench.random_beat() if rng.random() < 0.8 else None)

        # Beats in the pipeline are lost and the history restarts at quadrant 0
        for _ in range(rng.randrange(1, 5)):
            await bench.tick(bench.random_beat(), rst_n=0, valid=1)

        # A valid beat in the first cycle out of reset
        await bench.tick(bench.random_beat())
    for _ in range(LATENCY + 1):
        await bench.tick(None)
