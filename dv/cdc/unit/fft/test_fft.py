# =============================================================================
# test_fft.py : unit tests of the forward and inverse transforms
# =============================================================================

import math
import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import cdc_math as cm
import cdc_pack as cp

CLOCK_PS = 2000
RESET_CYCLES = 3
DRAIN = 4


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

class Stimulus:
    """Per-cycle inputs of both transforms, with garbage on every invalid cycle."""

    def __init__(self, n_fft, rng):
        self.n_fft = n_fft
        self.half = n_fft // 2
        self.rng = rng
        self.rst_n = []
        self.fft = []
        self.ifft = []
        self.reset(RESET_CYCLES)

    def garbage(self, component_w):
        top = 1 << (component_w - 1)
        points = self.rng.integers(-top, top, (cp.POLS, self.half, 2))
        return dict(valid=0, odd=int(self.rng.integers(2)), stamp=int(self.rng.integers(256)),
                    points=points)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.rst_n.append(1)
            self.fft.append(self.garbage(8))
            self.ifft.append(self.garbage(16))

    def reset(self, cycles):
        for _ in range(cycles):
            self.idle()
            self.rst_n[-1] = 0

    def block(self, points, gap=0):
        """One framed block of (pols, N, 2) samples as half A, gap idle cycles, half B."""
        points = np.asarray(points, dtype=np.int64)
        self.idle()
        self.fft[-1] = dict(valid=1, odd=0, stamp=0, points=points[:, :self.half])
        self.idle(gap)
        self.idle()
        self.fft[-1] = dict(valid=1, odd=1, stamp=0, points=points[:, self.half:])

    def spectrum(self, even, odd, stamp):
        """Both halves of a multiplied block, (pols, N/2, 2) each, on consecutive cycles."""
        for parity, points in ((0, even), (1, odd)):
            self.idle()
            self.ifft[-1] = dict(valid=1, odd=parity, stamp=stamp, points=np.asarray(points, dtype=np.int64))

    def word(self, item, component_bytes):
        tag = cp.pack_tag(item["valid"], item["odd"], item["stamp"])
        return cp.pack_bus(tag, item["points"], component_bytes)


# -----------------------------------------------------------------------------
# Expectations
# -----------------------------------------------------------------------------

def survives(rst_n, first, last):
    return all(rst_n[first:last + 1])


def expected_fft(stim, stages):
    """Output halves by cycle, from the B half and the A half held before it."""
    expected = {}
    held = None
    for cycle, item in enumerate(stim.fft):
        if not stim.rst_n[cycle]:
            held = None
            continue
        if not item["valid"]:
            continue
        if not item["odd"]:
            held = item["points"]
            continue
        assert held is not None, "stimulus gives half B without half A"
        block = np.concatenate((held, item["points"]), axis=1)
        even, odd = cm.forward(block)
        for parity, points in ((0, even), (1, odd)):
            out = cycle + 2 * stages + parity
            if survives(stim.rst_n, cycle, out):
                expected[out] = (dict(valid=1, odd=parity, stamp=0), points, block)
        held = None
    return expected


def expected_ifft(stim, stages):
    expected = {}
    for cycle, item in enumerate(stim.ifft):
        if not (stim.rst_n[cycle] and item["valid"] and not item["odd"]):
            continue
        following = stim.ifft[cycle + 1]
        assert following["valid"] and following["odd"], "stimulus gives an even half alone"
        out = cycle + 2 * stages + 1
        if survives(stim.rst_n, cycle, out):
            y = cm.inverse(item["points"], following["points"])
            expected[out] = (item["stamp"], y, item["points"], following["points"])
    return expected


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def read_tag(handle):
    value = handle.value
    return cp.unpack_tag(value.to_unsigned()) if value.is_resolvable else None


def read_points(handle, count):
    value = handle.value
    if not value.is_resolvable:
        return None
    return cp.unpack_bus(value.to_unsigned(), count, cp.SPEC_BYTES)[1]


def numpy_forward_error(block, even, odd):
    n_fft = block.shape[-2]
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[cm.lane_bins(n_fft, 0)] = cm.to_complex(even)
    spectrum[cm.lane_bins(n_fft, 1)] = cm.to_complex(odd)
    exact = np.fft.fft(cm.to_complex(block) * 2 ** cm.IN_SHIFT) / n_fft
    return float(np.max(np.abs(spectrum - exact)))


def numpy_inverse_error(even, odd, y):
    n_fft = 2 * even.shape[-2]
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[cm.lane_bins(n_fft, 0)] = cm.to_complex(even)
    spectrum[cm.lane_bins(n_fft, 1)] = cm.to_complex(odd)
    return float(np.max(np.abs(cm.to_complex(y) - np.fft.ifft(spectrum) * n_fft)))


def inverse_saturates(even, odd):
    """Whether any inverse stage of the model clips, by a run without clipping."""
    z = np.concatenate((even, odd))
    n_fft = z.shape[0]
    span = 1
    while span <= n_fft // 2:
        shape = z.shape
        groups = z.reshape((n_fft // (2 * span), 2, span, 2))
        a, b = groups[:, 0], groups[:, 1]
        t = cm.rnd(cm.cmul_conj(b, cm.twiddles(n_fft, np.arange(span) * (n_fft // (2 * span)))), 14)
        z = np.stack((a + t, a - t), axis=1).reshape(shape)
        if np.any(np.abs(z) > 32767) or np.any(z < -32768):
            return True
        span *= 2
    return False


class Checker:

    def __init__(self, dut, n_fft):
        self.dut = dut
        self.n_fft = n_fft
        self.errors = []
        self.even = None
        self.seen = dict(fft_halves=0, blocks=0, saturated_blocks=0, worst_forward=0.0, worst_inverse=0.0)

    def fail(self, message):
        self.errors.append(message)

    def check_fft(self, cycle, want):
        tag = read_tag(self.dut.fft_tag_o)
        if tag is None:
            self.fail(f"cycle {cycle}: fft_half_o tag unknown")
            return
        if want is None:
            if tag["valid"]:
                self.fail(f"cycle {cycle}: fft_half_o valid without a block")
            return
        points = read_points(self.dut.fft_half_o, self.n_fft // 2)
        if points is None:
            self.fail(f"cycle {cycle}: fft_half_o points unknown")
            return
        want_tag, want_points, block = want
        if tag != want_tag:
            self.fail(f"cycle {cycle}: fft tag {tag}, expected {want_tag}")
        if not np.array_equal(points, want_points):
            pol, lane, part = np.argwhere(points != want_points)[0]
            self.fail(f"cycle {cycle}: fft pol {pol} lane {lane} {'re im'.split()[part]} = "
                      f"{points[pol, lane, part]}, expected {want_points[pol, lane, part]}")
        self.seen["fft_halves"] += 1
        if not want_tag["odd"]:
            self.even = points
        elif self.even is not None:
            self.check_fft_numpy(block, self.even, points)
            self.even = None

    def check_fft_numpy(self, block, even, odd):
        bound = 2.2 * math.log2(self.n_fft)
        for pol in range(cp.POLS):
            error = numpy_forward_error(block[pol], even[pol], odd[pol])
            self.seen["worst_forward"] = max(self.seen["worst_forward"], error)
            if error >= bound:
                self.fail(f"forward error {error:.2f} LSB against numpy, bound {bound:.2f}")

    def check_ifft(self, cycle, want):
        tag = read_tag(self.dut.ifft_tag_o)
        if tag is None:
            self.fail(f"cycle {cycle}: ifft_block_o tag unknown")
            return
        if want is None:
            if tag["valid"]:
                self.fail(f"cycle {cycle}: ifft_block_o valid without a block")
            return
        points = read_points(self.dut.ifft_block_o, self.n_fft)
        if points is None:
            self.fail(f"cycle {cycle}: ifft_block_o points unknown")
            return
        stamp, y, even, odd = want
        if not tag["valid"] or tag["stamp"] != stamp:
            self.fail(f"cycle {cycle}: block tag {tag}, expected valid with stamp {stamp}")
        if not np.array_equal(points, y):
            pol, n, part = np.argwhere(points != y)[0]
            self.fail(f"cycle {cycle}: block pol {pol} point {n} {'re im'.split()[part]} = "
                      f"{points[pol, n, part]}, expected {y[pol, n, part]}")
        self.seen["blocks"] += 1
        for pol in range(cp.POLS):
            if inverse_saturates(even[pol], odd[pol]):
                self.seen["saturated_blocks"] += 1
                continue
            error = numpy_inverse_error(even[pol], odd[pol], points[pol])
            self.seen["worst_inverse"] = max(self.seen["worst_inverse"], error)
            if error >= 2.7 * self.n_fft:
                self.fail(f"inverse error {error:.1f} LSB against numpy, bound {2.7 * self.n_fft:.1f}")


def fft_size(dut):
    return 2 * cp.bus_points(len(dut.fft_half_i), cp.SAMPLE_BYTES)


async def run(dut, stim):
    n_fft = stim.n_fft
    stages = n_fft.bit_length() - 2
    stim.idle(2 * stages + DRAIN)
    want_fft = expected_fft(stim, stages)
    want_ifft = expected_ifft(stim, stages)
    checker = Checker(dut, n_fft)

    dut.rst_n.value = 0
    dut.fft_half_i.value = 0
    dut.ifft_half_i.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    started = time.perf_counter()
    for cycle in range(len(stim.rst_n)):
        await FallingEdge(dut.clk)
        dut.rst_n.value = stim.rst_n[cycle]
        dut.fft_half_i.value = stim.word(stim.fft[cycle], cp.SAMPLE_BYTES)
        dut.ifft_half_i.value = stim.word(stim.ifft[cycle], cp.SPEC_BYTES)
        await ReadOnly()

        checker.check_fft(cycle, want_fft.get(cycle))
        checker.check_ifft(cycle, want_ifft.get(cycle))
        if len(checker.errors) > 20:
            break

    elapsed = time.perf_counter() - started
    dut._log.info("N = %d: %d cycles in %.1f s", n_fft, len(stim.rst_n), elapsed)
    dut._log.info("checked: %s", checker.seen)
    for line in checker.errors[:20]:
        dut._log.error(line)
    assert not checker.errors, f"{len(checker.errors)} mismatches"
    return checker.seen


def require(condition, message):
    assert condition, f"stimulus too weak: {message}"


# -----------------------------------------------------------------------------
# Block patterns
# -----------------------------------------------------------------------------

def tone(n_fft, k, amplitude, phase=0.0):
    n = np.arange(n_fft)
    z = np.round(amplitude * np.exp(1j * (2 * np.pi * k * n / n_fft + phase)))
    return np.clip(np.stack((z.real, z.imag), axis=-1), -128, 127).astype(np.int64)


def corner_blocks(n_fft):
    shape = (n_fft, 2)
    alternating = np.tile([[127, -128], [-128, 127]], (n_fft // 2, 1))
    return [np.full(shape, -128), np.full(shape, 127), alternating, -alternating - 1,
            np.tile([[-128, 127]], (n_fft, 1))]


def random_spectrum(rng, n_fft, style):
    shape = (cp.POLS, n_fft // 2, 2)
    if style == 0:
        return rng.integers(-32768, 32768, shape)
    if style == 1:
        return rng.choice([-32768, 32767, -1, 0], shape)
    limit = int(32767 / (n_fft * math.sqrt(2))) - 4
    return rng.integers(-limit, limit + 1, shape)


# -----------------------------------------------------------------------------
# Forward transform tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_fft_impulses(dut):
    """A full-scale impulse at every point (every fourth at N = 256) of both polarizations."""
    n_fft = fft_size(dut)
    stim = Stimulus(n_fft, np.random.default_rng(3101))
    positions = range(0, n_fft, 1 if n_fft <= 32 else 4)
    for n in positions:
        block = np.zeros((cp.POLS, n_fft, 2), dtype=np.int64)
        block[0, n] = [-128, 127]
        block[1, n_fft - 1 - n] = [127, -128]
        stim.block(block)
    seen = await run(dut, stim)
    require(seen["fft_halves"] == 2 * len(positions), "every impulse checked")


@cocotb.test()
async def test_fft_tones(dut):
    """A full-scale tone in every bin. At N = 256, X takes the lower half of the bins and Y the upper."""
    n_fft = fft_size(dut)
    stim = Stimulus(n_fft, np.random.default_rng(3102))
    blocks = n_fft if n_fft <= 32 else n_fft // 2
    for k in range(blocks):
        other = n_fft - 1 - k if n_fft <= 32 else k + n_fft // 2
        stim.block(np.stack((tone(n_fft, k, 127.4), tone(n_fft, other, 127.4, 0.3))))
    seen = await run(dut, stim)
    require(seen["fft_halves"] == 2 * blocks, "every tone checked")


@cocotb.test()
async def test_fft_random_full_scale(dut):
    """Random full-scale blocks and the corner patterns, back to back."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3103)
    stim = Stimulus(n_fft, rng)
    corners = corner_blocks(n_fft)
    for first in corners:
        for second in corners:
            stim.block(np.stack((first, second)))
    for _ in range(120 if n_fft <= 32 else 24):
        stim.block(rng.integers(-128, 128, (cp.POLS, n_fft, 2)))
    seen = await run(dut, stim)
    require(seen["fft_halves"] > 2 * len(corners) ** 2, "corner blocks checked")


@cocotb.test()
async def test_fft_gaps(dut):
    """Gaps between the halves and between blocks, with garbage on invalid cycles."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3104)
    stim = Stimulus(n_fft, rng)
    gaps = [0, 1, 2, 5, 2 * n_fft.bit_length(), 40] + list(rng.integers(0, 12, 60 if n_fft <= 32 else 12))
    for gap in gaps:
        stim.idle(int(rng.integers(0, 4)) if rng.random() < 0.5 else 0)
        stim.block(rng.integers(-128, 128, (cp.POLS, n_fft, 2)), gap=int(gap))
    seen = await run(dut, stim)
    require(seen["fft_halves"] == 2 * len(gaps), "every block checked")


@cocotb.test()
async def test_fft_reset_mid_traffic(dut):
    """Reset between the halves and with blocks in flight; the next block is clean."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3105)
    stim = Stimulus(n_fft, rng)
    stages = n_fft.bit_length() - 2
    for delay in (0, 1, stages, 2 * stages - 1):
        stim.block(rng.integers(-128, 128, (cp.POLS, n_fft, 2)))
        stim.idle(delay)
        stim.reset(2)
        stim.block(rng.integers(-128, 128, (cp.POLS, n_fft, 2)))
        stim.idle(2 * stages + 2)
    # Half A held when the reset comes is dropped
    stim.idle()
    stim.fft[-1] = dict(valid=1, odd=0, stamp=0, points=np.full((cp.POLS, n_fft // 2, 2), 99))
    stim.idle(3)
    stim.reset(1)
    stim.block(rng.integers(-128, 128, (cp.POLS, n_fft, 2)), gap=2)
    seen = await run(dut, stim)
    require(seen["fft_halves"] >= 10, "blocks after reset")


# -----------------------------------------------------------------------------
# Inverse transform tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_ifft_random(dut):
    """Spectra of filtered random blocks and random spectra, every stamp."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3201)
    stim = Stimulus(n_fft, rng)
    coefs = cm.coefficients(cm.beta_from_ps_nm(-900, n_fft), 1024, n_fft)
    count = 100 if n_fft <= 32 else 24
    for index in range(count):
        if index % 3 == 0:
            even, odd = random_spectrum(rng, n_fft, 2), random_spectrum(rng, n_fft, 2)
        else:
            even, odd = cm.forward(rng.integers(-64, 64, (cp.POLS, n_fft, 2)))
            even, odd = cm.multiply(even, coefs, 0), cm.multiply(odd, coefs, 1)
        stim.spectrum(even, odd, stamp=int(rng.integers(256)))
        if rng.random() < 0.4:
            stim.idle(int(rng.integers(1, 5)))
    seen = await run(dut, stim)
    require(seen["blocks"] == count, "every block checked")


@cocotb.test()
async def test_ifft_saturation(dut):
    """Constant spectra that first clip at each stage, exact -32768, full-scale random."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3202)
    stim = Stimulus(n_fft, rng)
    half = n_fft // 2
    stages = n_fft.bit_length() - 1
    stamp = 0
    for stage in range(1, stages + 1):
        level = 1 << (15 - stage)
        for re, im in ((level, 0), (-level, 0), (0, level), (level, -level)):
            even = np.zeros((cp.POLS, half, 2), dtype=np.int64)
            even[0] = [re, im]
            even[1] = [-re, -im]
            odd = np.zeros_like(even)
            odd[1] = [re, im]
            stim.spectrum(even, odd, stamp=stamp)
            stamp = (stamp + 1) % 256
    full = np.full((cp.POLS, half, 2), 32767)
    for even, odd in ((full, full), (-full - 1, -full - 1), (full, -full - 1), (np.zeros_like(full), -full - 1)):
        stim.spectrum(even, odd, stamp=255)
    for _ in range(40 if n_fft <= 32 else 10):
        stim.spectrum(random_spectrum(rng, n_fft, 0), random_spectrum(rng, n_fft, 1), stamp=int(rng.integers(256)))
    seen = await run(dut, stim)
    require(seen["saturated_blocks"] > 20, "clipping blocks")


@cocotb.test()
async def test_ifft_reset_mid_traffic(dut):
    """Blocks in flight are lost in reset and the next one comes out clean."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(3203)
    stim = Stimulus(n_fft, rng)
    stages = n_fft.bit_length() - 2
    for delay in (0, 1, stages, 2 * stages):
        for _ in range(3):
            stim.spectrum(random_spectrum(rng, n_fft, 2), random_spectrum(rng, n_fft, 2), stamp=int(rng.integers(256)))
        stim.idle(delay)
        stim.reset(1)
        stim.spectrum(random_spectrum(rng, n_fft, 2), random_spectrum(rng, n_fft, 2), stamp=int(rng.integers(256)))
        stim.idle(2 * stages + 3)
    seen = await run(dut, stim)
    require(seen["blocks"] >= 4, "blocks after reset")
