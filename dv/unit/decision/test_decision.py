# =============================================================================
# test_decision.py : slicer and differential decoder against a Python model
# =============================================================================

import cmath
import math
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

# The channel generator's transmit mapping, an implementation apart from the block's
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import bits as link_bits  # noqa: E402

POLS = 2
SOFT_W = 8
BITS_W = 4
LATENCY = 3

FMT_QPSK = 0
FMT_16QAM = 1
QAM_SCALE_RESET = 57

# Hard bits of the quadrant difference q = 0, 1, 2, 3
GRAY = [0b00, 0b01, 0b11, 0b10]
EDGE_VALUES = [0, -1, 1, -128, 127]
SCALE_EDGES = [0, 1, 57, 64, 127, 128, 129, 255]


def quadrant(re_part, im_part):
    if re_part >= 0 and im_part >= 0:
        return 0
    if re_part < 0 and im_part >= 0:
        return 1
    if re_part < 0 and im_part < 0:
        return 2
    return 3


def inner_bits(re_part, im_part, scale):
    """Bits 3:2 of a 16QAM symbol: turned into quadrant 0, each axis against QAM_SCALE."""
    turned = {
        0: (re_part, im_part),
        1: (im_part, -re_part),
        2: (-re_part, -im_part),
        3: (-im_part, re_part),
    }
    a, b = turned[quadrant(re_part, im_part)]
    return (int(a >= scale) << 3) | (int(b >= scale) << 2)


def quarter_turn(symbol):
    re_part, im_part = symbol
    return -im_part, re_part


class DecisionModel:
    """Slicer and differential decoder, one valid beat at a time."""

    def __init__(self, p, en_16qam):
        self.p = p
        self.en_16qam = en_16qam
        self.last = [0] * POLS

    def reset(self):
        self.last = [0] * POLS

    def decide(self, symbols, fmt, scale):
        """symbols[pol][n] = (re, im); returns bits[pol][n]."""
        qam = self.en_16qam and fmt == FMT_16QAM
        bits = []
        for pol in range(POLS):
            quads = [quadrant(*s) for s in symbols[pol]]
            previous = [self.last[pol]] + quads[:-1]
            outer = [GRAY[(q - q_prev) % 4] for q, q_prev in zip(quads, previous)]
            inner = [inner_bits(*s, scale) if qam else 0 for s in symbols[pol]]
            bits.append([o | i for o, i in zip(outer, inner)])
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
        self.en_16qam = int(dut.EN_16QAM.value)
        self.model = DecisionModel(self.p, self.en_16qam)
        self.pipe = [None] * LATENCY
        self.cycle = 0
        self.beats = 0
        self.observed = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tag_valid.value = 0
        dut.tag_rest.value = 0
        dut.tag_fmt.value = 0
        dut.rcfg_noise.value = 0
        dut.qam_scale.value = QAM_SCALE_RESET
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

    def random_scale(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(SCALE_EDGES)
        return self.rng.randrange(256)

    def threshold_symbol(self, scale):
        """A symbol whose components sit on or beside the inner thresholds."""
        near = [v for v in (scale - 1, scale, scale + 1, -scale - 1, -scale, -scale + 1)
                if -128 <= v <= 127]
        choices = near + EDGE_VALUES
        return self.rng.choice(choices), self.rng.choice(choices)

    def threshold_beat(self, scale):
        return [[self.threshold_symbol(scale) if self.rng.random() < 0.7
                 else self.random_symbol() for _ in range(self.p)] for _ in range(POLS)]

    async def drive_reset(self, rst_n):
        # Reset is asserted a little after the edge, to keep the simulator's
        # asynchronous reset out of the time step of the clock edge
        if not rst_n and int(self.dut.rst_n.value):
            await Timer(2, unit="ns")
        self.dut.rst_n.value = rst_n

    async def tick(self, beat, rst_n=1, valid=None, fmt=None, scale=None):
        """Present one beat (None for a gap) and check the output of the cycle.

        The format and QAM_SCALE are random unless given, and change in every
        cycle, gaps included.
        """
        dut = self.dut
        valid = int(beat is not None) if valid is None else valid
        if beat is None:
            beat = self.random_beat()
        fmt = self.rng.getrandbits(1) if fmt is None else fmt
        scale = self.random_scale() if scale is None else scale
        await RisingEdge(dut.clk)
        await self.drive_reset(rst_n)
        dut.tag_valid.value = valid
        dut.tag_fmt.value = fmt
        dut.tag_rest.value = self.rng.getrandbits(len(dut.tag_rest))
        dut.rcfg_noise.value = self.rng.getrandbits(len(dut.rcfg_noise))
        dut.qam_scale.value = scale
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
            self.observed.append(out_bits)

        # The next beat, a clock early, as the PRBS checker takes it
        upcoming = self.pipe[0]
        next_valid = int(dut.next_valid.value)
        assert next_valid == int(upcoming is not None), (
            f"cycle {self.cycle}: next_valid {next_valid}")
        if upcoming is not None:
            next_bits = unpack(int(dut.next_bits.value), BITS_W, POLS * self.p)
            assert next_bits == [b for pol in upcoming[1] for b in pol], (
                f"cycle {self.cycle}: next bits")

        if rst_n and valid:
            self.pipe.append((beat, self.model.decide(beat, fmt, scale)))
        else:
            self.pipe.append(None)
        self.cycle += 1


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    dut._log.info(f"P = {bench.p}, EN_16QAM = {bench.en_16qam}")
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


@cocotb.test()
async def test_qam_inner_bits(dut):
    bench = await make_bench(dut, 14)
    rng = bench.rng

    # Every threshold crossing of both axes in all four quadrants
    for scale in SCALE_EDGES + [rng.randrange(256) for _ in range(8)]:
        for _ in range(4):
            await bench.tick(bench.threshold_beat(scale), fmt=FMT_16QAM, scale=scale)
    for _ in range(LATENCY + 1):
        await bench.tick(None)

    # Reference points of a constellation at the reset scale
    points = [(x, y) for x in (-85, -28, 28, 85) for y in (-85, -28, 28, 85)]
    stream = [points[i % len(points)] for i in range(POLS * bench.p)]
    beat = [stream[:bench.p], stream[bench.p:]]
    await bench.tick(beat, fmt=FMT_16QAM, scale=QAM_SCALE_RESET)
    for _ in range(LATENCY + 1):
        await bench.tick(None)
    if bench.en_16qam:
        inner = {(x, y): inner_bits(x, y, QAM_SCALE_RESET) for x, y in points}
        assert inner[(85, 85)] == 0b1100 and inner[(28, 28)] == 0b0000
        assert inner[(-85, 28)] == 0b0100 and inner[(-28, 85)] == 0b1000
        assert any(bits >> 2 for bits in bench.observed[-1])
    else:
        assert all(bits >> 2 == 0 for bits in bench.observed[-1])


@cocotb.test()
async def test_format_switching(dut):
    bench = await make_bench(dut, 15)
    rng = bench.rng

    # Format and scale change beat by beat, with and without gaps between beats
    beats = 400 if bench.p <= 8 else 150
    formats = [rng.getrandbits(1) for _ in range(beats)]
    for fmt in formats:
        scale = bench.random_scale()
        await bench.tick(bench.threshold_beat(scale), fmt=fmt, scale=scale)
        if rng.random() < 0.3:
            await bench.tick(None)
    switches = sum(a != b for a, b in zip(formats, formats[1:]))
    assert switches > beats // 4

    # Runs of one format around each switch
    for fmt in (FMT_16QAM, FMT_QPSK, FMT_16QAM, FMT_QPSK):
        for _ in range(rng.randrange(1, 6)):
            scale = bench.random_scale()
            await bench.tick(bench.threshold_beat(scale), fmt=fmt, scale=scale)
    for _ in range(LATENCY + 1):
        await bench.tick(None)


@cocotb.test()
async def test_rotation_invariance(dut):
    bench = await make_bench(dut, 16)
    rng = bench.rng

    def off_axis():
        value = rng.randrange(1, 128)
        return value if rng.getrandbits(1) else -value

    # A beat and its three quarter turns give the same inner bits
    for _ in range(20):
        scale = bench.random_scale()
        beat = [[(off_axis(), off_axis()) for _ in range(bench.p)] for _ in range(POLS)]
        start = len(bench.observed)
        for _ in range(4):
            await bench.tick(beat, fmt=FMT_16QAM, scale=scale)
            beat = [[quarter_turn(s) for s in pol] for pol in beat]
        for _ in range(LATENCY + 1):
            await bench.tick(None)
        turns = bench.observed[start:start + 4]
        assert len(turns) == 4
        inner = [[bits >> 2 for bits in out] for out in turns]
        assert inner[1] == inner[0] and inner[2] == inner[0] and inner[3] == inner[0]

        # The symbols within a beat moved on by a quarter turn each, so the
        # differential bits of every symbol after the first are unchanged
        outer = [[bits & 3 for bits in out] for out in turns]
        for pol in range(POLS):
            first = pol * bench.p
            rest = slice(first + 1, first + bench.p)
            assert outer[1][rest] == outer[0][rest]


@cocotb.test()
async def test_transmit_mapping(dut):
    """Symbols of the test channel's own differential mapping, under each
    absolute quarter turn and a residual rotation of up to 12 degrees, decide
    to the transmitted bits in both formats. The 16QAM points sit at QAM_SCALE
    / 2 and 3 QAM_SCALE / 2, whose decisions hold up to 14 degrees."""
    bench = await make_bench(dut, 17)
    rng = bench.rng
    p = bench.p
    beats = 24 if p > 8 else 200
    scale = QAM_SCALE_RESET
    formats = [(link_bits.QPSK, FMT_QPSK, 4)] + ([(link_bits.QAM16, FMT_16QAM, 16)] if bench.en_16qam else [])
    for name, fmt, count in formats:
        amplitude = (scale / 2) / (link_bits.QAM16_SCALE if fmt == FMT_16QAM else link_bits.QPSK_SCALE)
        for turns in range(4):
            sent = [[rng.randrange(count) for _ in range(beats * p)] for _ in range(POLS)]
            streams = []
            for pol in range(POLS):
                symbols, _ = link_bits.encode(sent[pol], name)
                tilt = math.radians(rng.uniform(-12.0, 12.0))
                turned = symbols * amplitude * cmath.exp(1j * (tilt + turns * math.pi / 2))
                streams.append([(max(-128, min(127, round(z.real))), max(-128, min(127, round(z.imag))))
                                for z in turned])
            start = len(bench.observed)
            for b in range(beats):
                beat = [streams[pol][b * p:(b + 1) * p] for pol in range(POLS)]
                await bench.tick(beat, fmt=fmt, scale=scale)
            for _ in range(LATENCY + 1):
                await bench.tick(None)
            out = bench.observed[start:start + beats]
            assert len(out) == beats
            for pol in range(POLS):
                got = [bits for beat in out for bits in beat[pol * p:(pol + 1) * p]]
                # The first symbol is differential against the quadrant left
                # by the previous run
                wrong = [n for n in range(1, beats * p) if got[n] != sent[pol][n]]
                assert not wrong, f"{name} turn {turns} pol {pol}: {len(wrong)} symbols wrong, first {wrong[0]}"
        # reset the decoder history between formats
        for _ in range(2):
            await bench.tick(None, rst_n=0)
