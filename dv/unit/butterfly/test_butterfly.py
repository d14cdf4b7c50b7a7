# =============================================================================
# test_butterfly.py : bit-exact unit tests of the butterfly
# =============================================================================

import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------

LANES = 4
POLS = 2
FILTERS = 4
NUM_TAPS = 15
HIST = NUM_TAPS - 1
SAMPLE_W = 8
TAP_W = 10
Y_W = 10
Y_SHIFT = 7
LATENCY = 6
SLIP_NONE, SLIP_SKIP, SLIP_REPEAT = 0, 1, 2
CLOCK_PS = 2000

# Tag fields, most significant first
TAG_FIELDS = (("valid", 1), ("first", 1), ("fmt", 1), ("phase", 1), ("slip", 2), ("hold", 1),
              ("los", 1), ("grad_pos", 48))


def pack_tag(tag):
    word = 0
    for name, width in TAG_FIELDS:
        word = (word << width) | (tag[name] & ((1 << width) - 1))
    return word


def unpack_tag(word):
    tag = {}
    for name, width in reversed(TAG_FIELDS):
        tag[name] = word & ((1 << width) - 1)
        word >>= width
    return tag


def pack_samples(samples):
    return int.from_bytes(samples.astype(np.int8).tobytes(), "little")


def pack_dist(taps, phase, slip):
    return (pack_taps(taps, phase) << 2) | slip


def pack_taps(taps, phase):
    word = 0
    mask = (1 << TAP_W) - 1
    for f in reversed(range(FILTERS)):
        for k in reversed(range(NUM_TAPS)):
            re, im = int(taps[f, k, 0]), int(taps[f, k, 1])
            word = (word << (2 * TAP_W)) | ((re & mask) << TAP_W) | (im & mask)
    return (word << 1) | phase


def unpack_window(word, width):
    raw = word.to_bytes(LANES * width, "little")
    return np.frombuffer(raw, dtype=np.int8).reshape(LANES, width).astype(np.int64)


def unpack_y(word, syms):
    fields = np.array([(word >> (Y_W * j)) & ((1 << Y_W) - 1) for j in range(2 * POLS * syms)])
    fields = np.where(fields >= 1 << (Y_W - 1), fields - (1 << Y_W), fields)
    # Element (pol, n) holds re above im
    return fields.reshape(POLS, syms, 2)[:, :, ::-1]


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------


def butterfly_outputs(window, taps, phase, syms):
    """Equalized symbols of one beat from its window (history then beat)."""
    xr, xi, yr, yi = window
    pos = 2 * np.arange(syms) + phase + HIST
    y = np.zeros((POLS, syms, 2), dtype=np.int64)
    for out in range(POLS):
        from_x = taps[2 * out]
        from_y = taps[2 * out + 1]
        v_re = (np.convolve(from_x[:, 0], xr) - np.convolve(from_x[:, 1], xi)
                + np.convolve(from_y[:, 0], yr) - np.convolve(from_y[:, 1], yi))
        v_im = (np.convolve(from_x[:, 0], xi) + np.convolve(from_x[:, 1], xr)
                + np.convolve(from_y[:, 0], yi) + np.convolve(from_y[:, 1], yr))
        y[out, :, 0] = v_re[pos]
        y[out, :, 1] = v_im[pos]
    rounded = (y + (1 << (Y_SHIFT - 1))) >> Y_SHIFT
    return np.clip(rounded, -(1 << (Y_W - 1)), (1 << (Y_W - 1)) - 1)


class Expected:
    """Per-cycle expectations from the stimulus, following the port timing.

    Reset acts in the cycle it is driven. The datapath has no reset, so every
    beat's symbols are checked, while a tag is lost if reset meets it anywhere
    in the pipeline.
    """

    def __init__(self, stim, syms):
        cycles = len(stim.valid)
        self.window = {}
        self.window_tag = {}
        self.y = {}
        self.tag = {}
        self.tag_invalid = set()
        self.slips = {"stamped": 0, "held": 0, "carried": 0, "replaced": 0}
        hist = np.zeros((LANES, HIST), dtype=np.int64)
        pending = SLIP_NONE
        for c in range(cycles - LATENCY):
            if not stim.rst_n[c]:
                hist[:] = 0
            window = np.concatenate([hist, stim.samples[c].astype(np.int64)], axis=1)
            phase = stim.phase[c + 1]

            # The slip with the taps of cycle c + 1 goes to beat c if it is
            # valid, or waits for the next valid beat
            slip = SLIP_NONE
            if not stim.rst_n[c + 1]:
                pending = SLIP_NONE
            else:
                arriving = int(stim.slip[c + 1])
                if arriving != SLIP_NONE and pending != SLIP_NONE:
                    self.slips["replaced"] += 1
                now = arriving if arriving != SLIP_NONE else pending
                if stim.valid[c] and stim.rst_n[c]:
                    slip = now
                    if now != SLIP_NONE:
                        self.slips["stamped"] += 1
                        self.slips["carried"] += int(arriving == SLIP_NONE)
                    pending = SLIP_NONE
                else:
                    self.slips["held"] += int(arriving != SLIP_NONE)
                    pending = now
            stamped = dict(stim.tag[c], phase=phase, slip=slip)
            if stim.rst_n[c] and stim.valid[c]:
                hist = window[:, -HIST:].copy()

            self.window[c + 1] = window
            self.y[c + LATENCY] = butterfly_outputs(window, stim.taps[c + 1], phase, syms)
            # The stamped tag leaves through the first tag register, one
            # clock after its window, and reset clears that register
            if not all(stim.rst_n[c + 1:c + 3]):
                self.window_tag[c + 2] = unpack_tag(0)
            elif all(stim.rst_n[c:c + 2]):
                self.window_tag[c + 2] = stamped
            else:
                self.window_tag[c + 2] = dict(unpack_tag(0), phase=phase)
            if all(stim.rst_n[c:c + LATENCY + 1]):
                self.tag[c + LATENCY] = stamped
            else:
                self.tag_invalid.add(c + LATENCY)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


class Stimulus:

    def __init__(self, rng, syms, cycles, valid_prob=0.8, longest_run=11, reset_at=None,
                 slip_prob=0.0):
        samples_per_beat = 2 * syms
        self.rst_n = np.ones(cycles, dtype=bool)
        self.rst_n[:3] = False
        if reset_at is not None:
            self.rst_n[reset_at:reset_at + 3] = False

        # Gaps of one to six beats
        self.valid = np.zeros(cycles, dtype=bool)
        c = 0
        while c < cycles:
            if rng.random() < valid_prob:
                run = int(rng.integers(1, longest_run + 1))
                self.valid[c:c + run] = True
            else:
                run = int(rng.integers(1, 7))
            c += run
        self.valid &= self.rst_n

        self.tag = [{
            "valid": int(self.valid[c]),
            "first": int(rng.integers(2)),
            "fmt": int(rng.integers(2)),
            "phase": int(rng.integers(2)),
            "slip": int(rng.integers(3)),
            "hold": int(rng.integers(2)),
            "los": int(rng.integers(2)),
            "grad_pos": int(rng.integers(1 << 48)),
        } for c in range(cycles)]

        # Sample styles change every few beats
        self.samples = np.zeros((cycles, LANES, samples_per_beat), dtype=np.int64)
        c = 0
        while c < cycles:
            run = int(rng.integers(1, 40))
            style = rng.integers(3)
            shape = (min(run, cycles - c), LANES, samples_per_beat)
            if style == 0:
                block = rng.integers(-128, 128, shape)
            elif style == 1:
                block = rng.choice([-128, -127, 127, 0], shape)
            else:
                block = np.clip(np.rint(rng.normal(0, 30, shape)), -128, 127)
            self.samples[c:c + run] = block
            c += run

        # Tap sets held for a while or changed every clock, with d
        # changing alone, with the taps, or not at all
        self.taps = np.zeros((cycles, FILTERS, NUM_TAPS, 2), dtype=np.int64)
        self.phase = np.zeros(cycles, dtype=np.int64)
        taps = self.random_taps(rng)
        phase = 0
        c = 0
        while c < cycles:
            hold = 1 if rng.random() < 0.3 else int(rng.integers(2, 30))
            what = rng.integers(4)
            if what in (0, 1):
                taps = self.random_taps(rng)
            if what in (1, 2):
                phase ^= 1
            self.taps[c:c + hold] = taps
            self.phase[c:c + hold] = phase
            c += hold

        # A slip comes with the taps for one cycle
        self.slip = np.where(rng.random(cycles) < slip_prob,
                             rng.choice([SLIP_SKIP, SLIP_REPEAT], cycles), SLIP_NONE)

    @staticmethod
    def random_taps(rng):
        style = rng.integers(4)
        shape = (FILTERS, NUM_TAPS, 2)
        if style == 0:
            taps = np.rint(rng.normal(0, 12, shape)).astype(np.int64)
            taps[0, 7, 0] = 256
            taps[3, 7, 0] = 256
        elif style == 1:
            taps = rng.integers(-512, 512, shape)
        elif style == 2:
            taps = rng.choice([-512, 511, -1, 0], shape)
        else:
            taps = np.rint(rng.normal(0, 60, shape)).astype(np.int64)
        return np.clip(taps, -512, 511)


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------


def symbols_per_clock(dut):
    return len(dut.samples_i) // (LANES * SAMPLE_W * 2)


def read(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return value.to_unsigned()


async def run(dut, stim):
    syms = symbols_per_clock(dut)
    cycles = len(stim.valid)
    expected = Expected(stim, syms)

    dut.rst_n.value = 0
    dut.samples_i.value = 0
    dut.tag_i.value = 0
    dut.taps_i.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    seen = {"y": 0, "window": 0, "tag": 0, "saturated": 0, "linear": 0}
    errors = []
    started = time.perf_counter()

    for c in range(cycles):
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(stim.rst_n[c])
        dut.samples_i.value = pack_samples(stim.samples[c])
        dut.tag_i.value = pack_tag(stim.tag[c])
        dut.taps_i.value = pack_dist(stim.taps[c], int(stim.phase[c]), int(stim.slip[c]))

        # Outputs of this cycle settle here
        await ReadOnly()

        if c in expected.window:
            word = read(dut.window_o)
            if word is None or not np.array_equal(unpack_window(word, 2 * syms + HIST), expected.window[c]):
                errors.append(f"cycle {c}: window_o differs")
            seen["window"] += 1

        if c in expected.window_tag:
            tag = read(dut.window_tag_o)
            if tag is None or unpack_tag(tag) != expected.window_tag[c]:
                errors.append(f"cycle {c}: window_tag_o {tag and unpack_tag(tag)} != {expected.window_tag[c]}")

        if c in expected.y:
            word = read(dut.y_o)
            want = expected.y[c]
            if word is None:
                errors.append(f"cycle {c}: y_o unknown")
            else:
                got = unpack_y(word, syms)
                if not np.array_equal(got, want):
                    bad = np.argwhere(got != want)[0]
                    errors.append(f"cycle {c}: y_o{list(bad)} = {got[tuple(bad)]}, expected {want[tuple(bad)]}")
            limit = 1 << (Y_W - 1)
            seen["y"] += 1
            seen["saturated"] += int(np.count_nonzero((want == limit - 1) | (want == -limit)))
            seen["linear"] += int(np.count_nonzero((want > -limit) & (want < limit - 1)))

        if c in expected.tag:
            tag = read(dut.tag_o)
            if tag is None or unpack_tag(tag) != expected.tag[c]:
                errors.append(f"cycle {c}: tag_o {tag and unpack_tag(tag)} != {expected.tag[c]}")
        elif c in expected.tag_invalid:
            tag = read(dut.tag_o)
            if tag is None or unpack_tag(tag)["valid"]:
                errors.append(f"cycle {c}: tag_o valid across reset")
            seen["tag"] += 1

        if len(errors) > 20:
            break

    elapsed = time.perf_counter() - started
    dut._log.info("P = %d: %d cycles in %.1f s, %.1f cycles/s", syms, cycles, elapsed, cycles / elapsed)
    dut._log.info("checked: %s, slips %s", seen, expected.slips)
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    seen.update(expected.slips)
    return seen


def require(condition, message):
    assert condition, f"stimulus too weak: {message}"


def cycles_for(dut, short, long):
    return short if symbols_per_clock(dut) <= 8 else long


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_random_traffic(dut):
    """Random samples, taps and d changes, with gaps."""
    rng = np.random.default_rng(1201)
    stim = Stimulus(rng, symbols_per_clock(dut), cycles_for(dut, 3000, 600))
    seen = await run(dut, stim)
    require(seen["saturated"] > 100 and seen["linear"] > 100, "saturation and linear outputs")
    require(np.count_nonzero(np.diff(stim.phase)) > 10, "d changes")
    require(np.count_nonzero(~stim.valid[3:]) > 20, "gaps")


@cocotb.test()
async def test_sparse_valid(dut):
    """Mostly gaps, so the history spans many invalid beats."""
    rng = np.random.default_rng(1202)
    stim = Stimulus(rng, symbols_per_clock(dut), cycles_for(dut, 2000, 400), valid_prob=0.3, longest_run=2)
    await run(dut, stim)
    isolated = stim.valid[1:-1] & ~stim.valid[:-2] & ~stim.valid[2:]
    require(np.count_nonzero(isolated) > 5, "isolated valid beats")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic clears the history and drops the beats in flight."""
    rng = np.random.default_rng(1203)
    cycles = cycles_for(dut, 600, 200)
    stim = Stimulus(rng, symbols_per_clock(dut), cycles, reset_at=cycles // 2)
    seen = await run(dut, stim)
    require(seen["tag"] >= LATENCY, "beats lost in reset")


@cocotb.test()
async def test_slip_stamp(dut):
    """Slips on valid and invalid beats, kept for the next valid beat or replaced."""
    rng = np.random.default_rng(1204)
    cycles = cycles_for(dut, 1500, 400)
    stim = Stimulus(rng, symbols_per_clock(dut), cycles, valid_prob=0.5, longest_run=3,
                    reset_at=cycles // 2, slip_prob=0.15)
    seen = await run(dut, stim)
    require(seen["stamped"] > 20, "slips stamped")
    require(seen["held"] > 10 and seen["carried"] > 5, "slips kept over invalid beats")
    require(seen["replaced"] > 2, "pending slips replaced")
