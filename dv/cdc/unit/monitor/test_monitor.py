# =============================================================================
# test_monitor.py : unit tests of the monitor's pair select and block sum
# =============================================================================

import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import cdc_math as cm
import cdc_pack as cp

CLOCK_PS = 2000
PAIR_W = 6
SEL_W = PAIR_W + 1
T_W = 4
COUNT_W = 16

# Even half at the monitor in cycle m + 4, result in cycle m + 12
HALF_DELAY = 4
RESULT_DELAY = 12 - HALF_DELAY

# A restart in cycle X drops blocks whose even half arrives up to X + 4
SETTLE = HALF_DELAY + 1
DRAIN = RESULT_DELAY + 2


# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

def pack_cfg(enable, log2_blocks, sels):
    word = (int(enable) << T_W) | int(log2_blocks)
    for sel_enable, pair in reversed(sels):
        word = (word << SEL_W) | (int(sel_enable) << PAIR_W) | (int(pair) & ((1 << PAIR_W) - 1))
    return word


def unpack_res(word):
    mask = (1 << cm.MON_ACC_W) - 1
    power_x = word & mask
    power_y = (word >> cm.MON_ACC_W) & mask
    stamp = (word >> (2 * cm.MON_ACC_W)) & ((1 << cp.STAMP_W) - 1)
    count = (word >> (2 * cm.MON_ACC_W + cp.STAMP_W)) & ((1 << COUNT_W) - 1)
    return dict(count=count, stamp=stamp, power=(power_x, power_y))


def read(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def fft_size(dut):
    return 2 * cp.bus_points(len(dut.half_i), cp.SPEC_BYTES)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

class Stimulus:
    """Multiply output halves with settings that change only between blocks."""

    def __init__(self, n_fft, rng):
        self.n_fft = n_fft
        self.rng = rng
        self.rst_n = []
        self.half = []
        self.cfg = []
        self.restart = []
        self.setting = dict(enable=0, log2_blocks=11, sels=[(0, 0)] * cm.MON_SELS)
        self.reset(3)

    def garbage(self):
        points = self.rng.integers(-32768, 32768, (cp.POLS, self.n_fft // 2, 2))
        return dict(valid=0, odd=int(self.rng.integers(2)), stamp=int(self.rng.integers(256)), points=points)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.rst_n.append(1)
            self.half.append(self.garbage())
            self.cfg.append(dict(self.setting))
            self.restart.append(0)

    def reset(self, cycles):
        self.idle(cycles)
        for index in range(1, cycles + 1):
            self.rst_n[-index] = 0

    def configure(self, enable, log2_blocks, sels):
        """Register write in one cycle, new settings from the next, then the settle time."""
        self.idle(DRAIN)
        self.idle()
        self.restart[-1] = 1
        self.setting = dict(enable=enable, log2_blocks=log2_blocks, sels=list(sels))
        self.idle(SETTLE)

    def block(self, even, odd, stamp=0, gap=0):
        for parity, points in ((0, even), (1, odd)):
            self.idle()
            self.half[-1] = dict(valid=1, odd=parity, stamp=stamp, points=np.asarray(points, dtype=np.int64))
        self.idle(gap)

    def __len__(self):
        return len(self.rst_n)


# -----------------------------------------------------------------------------
# Expectations
# -----------------------------------------------------------------------------

def expected(stim):
    """done_o and res_o of every cycle, and the energy of every block.

    A block belongs to the settings of its multiply cycle m (cfg_i of cycle
    m), and a restart in cycle X splits the blocks with m <= X from those
    with m > X.
    """
    done = np.zeros(len(stim) + RESULT_DELAY + 1, dtype=bool)
    results = {}
    energies = []
    result = dict(count=0, stamp=0, power=(0, 0))
    window = None
    last_m = -1
    for cycle in range(len(stim)):
        if not stim.rst_n[cycle]:
            window = None
            result = dict(count=0, stamp=0, power=(0, 0))
            results[cycle] = result
            last_m = cycle
            continue
        half = stim.half[cycle]
        if not (half["valid"] and not half["odd"]):
            continue
        m = cycle - HALF_DELAY
        if any(stim.restart[x] for x in range(max(last_m, 0), m)):
            window = None
        last_m = m
        setting = stim.cfg[m]
        if not setting["enable"]:
            continue
        odd = stim.half[cycle + 1]["points"]
        energy = [cm.monitor_energy(half["points"][pol], odd[pol], setting["sels"]) for pol in range(cp.POLS)]
        energies.append(energy)
        if window is not None and window["stamp"] != half["stamp"]:
            window = None
        if window is None:
            window = dict(stamp=half["stamp"], blocks=0, power=[0, 0])
        window["power"] = [cm.monitor_accumulate(window["power"][pol], energy[pol]) for pol in range(cp.POLS)]
        window["blocks"] += 1
        if window["blocks"] == 1 << setting["log2_blocks"]:
            done[cycle + RESULT_DELAY] = True
            pending = dict(count=(result["count"] + 1) % (1 << COUNT_W), stamp=window["stamp"],
                           power=tuple(window["power"]))
            results[cycle + RESULT_DELAY + 1] = pending
            result = pending
            window = None
    held = dict(count=0, stamp=0, power=(0, 0))
    by_cycle = []
    for cycle in range(len(stim)):
        held = results.get(cycle, held)
        by_cycle.append(held)
    return done, by_cycle, energies


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

async def run(dut, stim):
    stim.idle(DRAIN)
    done, results, energies = expected(stim)

    dut.rst_n.value = 0
    dut.half_i.value = 0
    dut.cfg_i.value = 0
    dut.restart_i.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    errors = []
    started = time.perf_counter()
    checked = 0
    for cycle in range(len(stim)):
        await FallingEdge(dut.clk)
        half = stim.half[cycle]
        setting = stim.cfg[cycle]
        dut.rst_n.value = stim.rst_n[cycle]
        dut.half_i.value = cp.pack_bus(cp.pack_tag(half["valid"], half["odd"], half["stamp"]), half["points"],
                                       cp.SPEC_BYTES)
        dut.cfg_i.value = pack_cfg(setting["enable"], setting["log2_blocks"], setting["sels"])
        dut.restart_i.value = stim.restart[cycle]
        await ReadOnly()

        seen = read(dut.done_o)
        if seen != int(done[cycle]):
            errors.append(f"cycle {cycle}: done_o = {seen}, expected {int(done[cycle])}")
        word = read(dut.res_o)
        res = None if word is None else unpack_res(word)
        if res != results[cycle]:
            errors.append(f"cycle {cycle}: res_o = {res}, expected {results[cycle]}")
        checked += int(done[cycle])
        if len(errors) > 20:
            break

    elapsed = time.perf_counter() - started
    dut._log.info("N = %d: %d cycles in %.1f s, %d results", stim.n_fft, len(stim), elapsed, checked)
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return checked, energies


def require(condition, message):
    assert condition, f"stimulus too weak: {message}"


def random_half(rng, n_fft, style):
    shape = (cp.POLS, n_fft // 2, 2)
    if style == 0:
        return rng.integers(-32768, 32768, shape)
    if style == 1:
        return rng.choice([-32768, 32767, 0, -1], shape)
    return np.clip(np.rint(rng.normal(0, 3000, shape)), -32768, 32767).astype(np.int64)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_each_select_alone(dut):
    """One select at a time, with the halves far apart, one block per window."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5101)
    stim = Stimulus(n_fft, rng)
    for select in range(cm.MON_SELS):
        sels = [(0, int(rng.integers(64))) for _ in range(cm.MON_SELS)]
        sels[select] = (1, int(rng.integers(64)))
        stim.configure(1, 0, sels)
        for style in range(3):
            stim.block(random_half(rng, n_fft, style), random_half(rng, n_fft, style), stamp=select)
    checked, energies = await run(dut, stim)
    require(checked == 3 * cm.MON_SELS, "every block a result")
    require(sum(e > 0 for pair in energies for e in pair) > cm.MON_SELS, "non-zero energies")


@cocotb.test()
async def test_every_pair_value(dut):
    """Every stored PAIR value and the ones above it that wrap, in both halves."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5102)
    stim = Stimulus(n_fft, rng)
    values = list(range(1 << PAIR_W)) if n_fft <= 32 else list(range(n_fft // 4)) + [64 - 1]
    for index, value in enumerate(values):
        sels = [(0, 0)] * cm.MON_SELS
        sels[index % 8] = (1, value)
        sels[8 + (index * 3) % 8] = (1, value)
        stim.configure(1, 0, sels)
        stim.block(random_half(rng, n_fft, 2), random_half(rng, n_fft, 2), stamp=index % 256, gap=int(rng.integers(3)))
    checked, _ = await run(dut, stim)
    require(checked == len(values), "every pair value")


@cocotb.test()
async def test_halves_and_enables(dut):
    """Random select enables over distinct even and odd halves, blocks back to back."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5103)
    stim = Stimulus(n_fft, rng)
    for round_index in range(24 if n_fft <= 32 else 8):
        sels = [(int(rng.random() < 0.5), int(rng.integers(64))) for _ in range(cm.MON_SELS)]
        if round_index == 0:
            sels = [(1, pair) for _, pair in sels]
        stim.configure(1, 0, sels)
        for _ in range(4):
            even = random_half(rng, n_fft, int(rng.integers(3)))
            stim.block(even, -even[:, ::-1] - 1 if rng.random() < 0.3 else random_half(rng, n_fft, 2),
                       stamp=round_index)
    checked, _ = await run(dut, stim)
    require(checked >= 4 * 8, "results")


@cocotb.test()
async def test_block_sum_saturates(dut):
    """Full-scale pairs in all sixteen selects, so the block sum clips at 20 bits."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5104)
    stim = Stimulus(n_fft, rng)
    sels = [(1, select % (n_fft // 4)) for select in range(cm.MON_SELS)]
    stim.configure(1, 0, sels)
    half = n_fft // 2
    for low, high in (((32767, 32767), (32767, 0)), ((-32768, -32768), (-32768, 0)),
                      ((-32768, 32767), (0, -32768))):
        even = np.zeros((cp.POLS, half, 2), dtype=np.int64)
        even[:, 0::2] = low
        even[:, 1::2] = high
        stim.block(even, even.copy())
    checked, energies = await run(dut, stim)
    require(max(max(pair) for pair in energies) > (1 << 38), "clipped block sums")


@cocotb.test()
async def test_windows_accumulate(dut):
    """Windows of 4 blocks, then enough full-scale blocks to clip A at 48 bits."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5105)
    stim = Stimulus(n_fft, rng)
    sels = [(1, select % (n_fft // 4)) for select in range(cm.MON_SELS)]
    stim.configure(1, 2, sels)
    for _ in range(12):
        stim.block(random_half(rng, n_fft, 0), random_half(rng, n_fft, 0), stamp=3)
    stim.configure(0, 2, sels)
    for _ in range(3):
        stim.block(random_half(rng, n_fft, 0), random_half(rng, n_fft, 0), stamp=3)
    stim.configure(1, 10, sels)
    even = np.zeros((cp.POLS, n_fft // 2, 2), dtype=np.int64)
    even[:, 0::2] = [-32768, -32768]
    even[:, 1::2] = [-32768, 0]
    for _ in range(1 << 10):
        stim.block(even, even, stamp=9)
    checked, energies = await run(dut, stim)
    require(checked == 4, "three short windows and a clipped one")
    require(sum(pair[0] for pair in energies[-(1 << 10):]) >= 1 << cm.MON_ACC_W, "A clips at 48 bits")


@cocotb.test()
async def test_reset_clears_results(dut):
    """Reset zeroes the results and the count, and windows start again after it."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5106)
    stim = Stimulus(n_fft, rng)
    sels = [(1, select % (n_fft // 4)) for select in range(cm.MON_SELS)]
    stim.configure(1, 0, sels)
    for _ in range(3):
        stim.block(random_half(rng, n_fft, 0), random_half(rng, n_fft, 0), stamp=1)
    stim.idle(DRAIN)
    stim.setting = dict(enable=0, log2_blocks=11, sels=[(0, 0)] * cm.MON_SELS)
    stim.reset(2)
    stim.configure(1, 0, sels)
    for _ in range(2):
        stim.block(random_half(rng, n_fft, 0), random_half(rng, n_fft, 0), stamp=2)
    checked, _ = await run(dut, stim)
    require(checked == 5, "results before and after reset")


@cocotb.test()
async def test_write_around_a_window_end(dut):
    """A settings write in every cycle around a window's last block, clearing EN or changing the pairs."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(5107)
    stim = Stimulus(n_fft, rng)
    sels = [(1, select % (n_fft // 4)) for select in range(cm.MON_SELS)]
    other = [(1, (select + 3) % (n_fft // 4)) for select in range(cm.MON_SELS)]
    for offset in range(-2, HALF_DELAY + 3):
        for enable in (0, 1):
            stim.configure(1, 1, sels)
            stim.block(random_half(rng, n_fft, 2), random_half(rng, n_fft, 2), stamp=4)
            stim.block(random_half(rng, n_fft, 2), random_half(rng, n_fft, 2), stamp=4)
            # Write completes in cycle X = m + offset of the window's last block
            m = len(stim) - 2 - HALF_DELAY
            while len(stim) < m + offset + 2:
                stim.idle()
            stim.restart[m + offset] = 1
            stim.setting = dict(enable=enable, log2_blocks=1, sels=other)
            for cycle in range(m + offset + 1, len(stim)):
                stim.cfg[cycle] = dict(stim.setting)
            stim.idle(2)
            stim.block(random_half(rng, n_fft, 2), random_half(rng, n_fft, 2), stamp=4)
            stim.block(random_half(rng, n_fft, 2), random_half(rng, n_fft, 2), stamp=4)
    checked, _ = await run(dut, stim)
    require(checked >= 2 * (HALF_DELAY + 3), "windows completed before the writes")
