# =============================================================================
# test_engine.py : unit tests of the coefficient engine
# =============================================================================

import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import cdc_math as cm

CLOCK_PS = 2000
FIRST_WRITE = 8
BETA_MIN = -(1 << (cm.BETA_W - 1))
BETA_MAX = (1 << (cm.BETA_W - 1)) - 1
GAIN_MAX = (1 << cm.GAIN_W) - 1
TARGET_FILL = 64


# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

def pack_commit(start, beta, gain):
    beta_bits = int(beta) & ((1 << cm.BETA_W) - 1)
    return (int(start) << (cm.BETA_W + cm.GAIN_W)) | (beta_bits << cm.GAIN_W) | int(gain)


def unpack_coef(word):
    mask = (1 << cm.COEF_W) - 1
    re, im = (word >> cm.COEF_W) & mask, word & mask
    sign = 1 << (cm.COEF_W - 1)
    return [re - 2 * sign if re & sign else re, im - 2 * sign if im & sign else im]


def fft_size(dut):
    return 1 << len(dut.addr_o)


def read(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


# -----------------------------------------------------------------------------
# Stimulus and expectations
# -----------------------------------------------------------------------------

class Stimulus:
    """Commits with BETA and GAIN that wander between them, as the registers allow."""

    def __init__(self, rng):
        self.rng = rng
        self.rst_n = []
        self.start = []
        self.beta = []
        self.gain = []
        self.reset(3)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.rst_n.append(1)
            self.start.append(0)
            self.beta.append(int(self.rng.integers(BETA_MIN, BETA_MAX + 1)))
            self.gain.append(int(self.rng.integers(0, GAIN_MAX + 1)))

    def reset(self, cycles):
        self.idle(cycles)
        for index in range(1, cycles + 1):
            self.rst_n[-index] = 0

    def commit(self, beta, gain):
        self.idle()
        self.start[-1] = 1
        self.beta[-1] = int(beta)
        self.gain[-1] = int(gain)

    def __len__(self):
        return len(self.rst_n)


def phase_of(run, cycle, n_fft):
    """Where a run that started in its commit cycle stands in a later cycle."""
    if run is None:
        return "idle"
    offset = cycle - run[0]
    if offset < FIRST_WRITE:
        return "before the first write"
    if offset < n_fft + FIRST_WRITE - 1:
        return "writing"
    if offset == n_fft + FIRST_WRITE - 1:
        return "last write"
    return "idle"


def expected(stim, n_fft):
    """Outputs by cycle and the state of the engine at every commit."""
    want = []
    states = []
    fills = []
    run = None
    coef_cache = {}
    for cycle in range(len(stim)):
        if not stim.rst_n[cycle]:
            run = None
            want.append(dict(busy=0, write=0, done=0))
            continue
        out = dict(busy=0, write=0, done=0)
        if run is not None:
            offset = cycle - run[0]
            if 1 <= offset <= n_fft + FIRST_WRITE - 1:
                out["busy"] = 1
            if FIRST_WRITE <= offset <= n_fft + FIRST_WRITE - 1:
                out["write"] = 1
                out["addr"] = offset - FIRST_WRITE
                out["data"] = run[1][offset - FIRST_WRITE].tolist()
            if offset == n_fft + FIRST_WRITE - 1:
                out["done"] = 1
                fills.append(offset + 1)
        want.append(out)
        if stim.start[cycle]:
            states.append(phase_of(run, cycle, n_fft))
            key = (stim.beta[cycle], stim.gain[cycle])
            if key not in coef_cache:
                coef_cache[key] = cm.coefficients(*key, n_fft)
            run = (cycle, coef_cache[key])
    return want, states, fills


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

async def run(dut, stim):
    n_fft = fft_size(dut)
    stim.idle(n_fft + FIRST_WRITE + 2)
    want, states, fills = expected(stim, n_fft)

    dut.rst_n.value = 0
    dut.commit_i.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    errors = []
    writes = 0
    started = time.perf_counter()
    for cycle in range(len(stim)):
        await FallingEdge(dut.clk)
        dut.rst_n.value = stim.rst_n[cycle]
        dut.commit_i.value = pack_commit(stim.start[cycle], stim.beta[cycle], stim.gain[cycle])
        await ReadOnly()

        out = want[cycle]
        for name in ("busy", "write", "done"):
            seen = read(getattr(dut, f"{name}_o"))
            if seen != out[name]:
                errors.append(f"cycle {cycle}: {name}_o = {seen}, expected {out[name]}")
        if out["write"]:
            addr = read(dut.addr_o)
            word = read(dut.data_o)
            data = None if word is None else unpack_coef(word)
            if addr != out["addr"] or data != out["data"]:
                errors.append(f"cycle {cycle}: write of bin {addr} = {data}, expected bin {out['addr']} = {out['data']}")
            writes += 1
        if len(errors) > 20:
            break

    elapsed = time.perf_counter() - started
    dut._log.info("N = %d: %d cycles in %.1f s, %d writes checked", n_fft, len(stim), elapsed, writes)
    dut._log.info("commits by engine state: %s", {s: states.count(s) for s in sorted(set(states))})
    if fills:
        dut._log.info("staging set complete %d clocks after its commit (target N + %d = %d)",
                      max(fills), TARGET_FILL, n_fft + TARGET_FILL)
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    assert all(fill <= n_fft + TARGET_FILL for fill in fills), "staging set filled too late"
    return states, fills


def require(condition, message):
    assert condition, f"stimulus too weak: {message}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_coefficients_across_the_range(dut):
    """Whole runs at both ends of BETA and GAIN, at zero, negative and random values."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(4101)
    stim = Stimulus(rng)
    betas = [0, 1, -1, BETA_MAX, BETA_MIN, cm.beta_from_ps_nm(2500, 256), cm.beta_from_ps_nm(-2500, 256),
             cm.beta_from_ps_nm(2500, 32), cm.beta_from_ps_nm(-2500, 32)]
    gains = [1024, GAIN_MAX, 0, 1, 700]
    pairs = [(beta, gains[index % len(gains)]) for index, beta in enumerate(betas)]
    pairs += [(0, gain) for gain in gains] + [(BETA_MIN, GAIN_MAX), (BETA_MAX, 1)]
    extra = 6 if n_fft <= 32 else 1
    pairs += [(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1))) for _ in range(extra)]
    for beta, gain in pairs:
        stim.commit(beta, gain)
        stim.idle(n_fft + FIRST_WRITE + int(rng.integers(0, 4)))
    _, fills = await run(dut, stim)
    require(len(fills) == len(pairs), "every run completes")


@cocotb.test()
async def test_restart_in_every_state(dut):
    """A second commit at every offset that matters after the first one."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(4102)
    stim = Stimulus(rng)
    last = n_fft + FIRST_WRITE - 1
    offsets = [1, 2, 3, FIRST_WRITE - 1, FIRST_WRITE, FIRST_WRITE + 1, n_fft // 2, last - 1, last, last + 1, last + 2]
    for offset in offsets:
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
        stim.idle(offset - 1)
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
        stim.idle(last + 2)
    # Commits on consecutive cycles, the last one wins
    for beta in (100, -100, 5000, BETA_MIN):
        stim.commit(beta, 1024)
    stim.idle(last + 2)
    states, _ = await run(dut, stim)
    for state in ("idle", "before the first write", "writing", "last write"):
        require(state in states, f"commit while {state}")


@cocotb.test()
async def test_random_commits(dut):
    """Commits at random times, often inside a run."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(4103)
    stim = Stimulus(rng)
    length = 6000 if n_fft <= 32 else 3000
    while len(stim) < length:
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
        draw = rng.random()
        if draw < 0.4:
            stim.idle(int(rng.integers(0, 2 * FIRST_WRITE)))
        elif draw < 0.7:
            stim.idle(int(rng.integers(0, n_fft + FIRST_WRITE)))
        else:
            stim.idle(int(rng.integers(n_fft + FIRST_WRITE - 2, n_fft + 3 * FIRST_WRITE)))
    states, fills = await run(dut, stim)
    require(states.count("writing") > 5 and states.count("before the first write") > 0, "restarts")
    require(len(fills) > 5, "completed runs")


@cocotb.test()
async def test_reset_mid_run(dut):
    """Reset before, during and at the end of a run; a commit right after it."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(4104)
    stim = Stimulus(rng)
    last = n_fft + FIRST_WRITE - 1
    for offset in (1, FIRST_WRITE - 1, FIRST_WRITE + 3, last):
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), 1024)
        stim.idle(offset - 1)
        stim.reset(2)
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
        stim.idle(last + 2)
    _, fills = await run(dut, stim)
    require(len(fills) == 4, "runs after reset")


@cocotb.test()
async def test_quiet_without_commit(dut):
    """No write, done or busy after reset or after a finished run until a commit."""
    n_fft = fft_size(dut)
    rng = np.random.default_rng(4105)
    stim = Stimulus(rng)
    last = n_fft + FIRST_WRITE - 1
    # Hold off well past N + 64, so an engine that starts on its own late
    # still shows within the quiet stretch.
    quiet = 4 * n_fft + TARGET_FILL

    # after reset
    stim.idle(quiet)

    # after a finished run, twice
    for _ in range(2):
        stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
        stim.idle(last + quiet)

    # after a restarted run
    stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), 1024)
    stim.idle(n_fft // 2)
    stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), int(rng.integers(0, GAIN_MAX + 1)))
    stim.idle(last + quiet)

    # after a reset in mid-run
    stim.commit(int(rng.integers(BETA_MIN, BETA_MAX + 1)), 1024)
    stim.idle(FIRST_WRITE + 2)
    stim.reset(2)
    stim.idle(quiet)

    _, fills = await run(dut, stim)
    require(len(fills) == 3, "runs that finish")
