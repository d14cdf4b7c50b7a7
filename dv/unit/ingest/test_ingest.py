# =============================================================================
# test_ingest.py : bit-exact unit tests of the ingest unit
# =============================================================================

import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import ingest_ref as ref

SEED = int(os.environ.get("INGEST_SEED", "7"))
ADC_W = 8
SKEW_W = 13
POS_W = 6
GRAD_MAX = 8


def sample_count(dut):
    return len(dut.adc_lanes_i) // (ref.LANES * ADC_W)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

BASE_CFG = {
    "fmt": 0,
    "dc_en": 1,
    "agc_en": 1,
    "dc_shift": 10,
    "agc_shift": 12,
    "agc_gain": 256,
    "agc_target": 1024,
    "los_floor": 1,
    "los_count": 16,
    "skew": (0, 0, 0, 0),
    "grad_pos": (0, 1, 2, 3, 0, 0, 0, 0),
}


def skew(integer, frac):
    return (integer << 8) | frac


def valid_pattern(rng, n):
    valid = np.ones(n, dtype=bool)
    t = 0
    while t < n:
        burst = int(rng.integers(1, 60))
        t += burst
        if t >= n:
            break
        kind = rng.random()
        gap = 1 if kind < 0.5 else int(rng.integers(2, 6)) if kind < 0.85 else int(rng.integers(10, 40))
        valid[t:t + gap] = False
        t += gap
    return valid


def sample_data(rng, n, s_len, offsets, sigma):
    data = np.empty((n, ref.LANES, s_len), dtype=np.int64)
    for lane in range(ref.LANES):
        data[:, lane, :] = np.rint(rng.normal(offsets[lane], sigma, size=(n, s_len)))
    # Short stretches at full scale drive the gain and FIR into saturation
    for start in rng.integers(0, n, size=max(1, n // 200)):
        stop = min(n, int(start) + 6)
        data[start:stop] = rng.integers(-128, 128, size=data[start:stop].shape)
    return np.clip(data, -128, 127)


def build_cfg(n_total, changes):
    """changes: list of (t_a, fields). Fields are active from cycle t_a + 1."""
    cfg = []
    activated = [False] * n_total
    current = dict(BASE_CFG)
    pending = {t_a + 1: fields for t_a, fields in changes}
    for c in range(n_total):
        if c in pending:
            current = dict(current)
            current.update(pending[c])
            activated[c] = True
        cfg.append(current)
    return cfg, activated


class Segment:
    def __init__(self, valid, data, cfg, activated):
        self.valid = valid
        self.data = data
        self.cfg = cfg
        self.activated = activated
        self.n = len(valid)
        self.ready = np.ones(self.n, dtype=bool)


def make_segment(rng, s_len, n, changes, offsets, sigma, quiet=None):
    valid = valid_pattern(rng, n)
    data = sample_data(rng, n, s_len, offsets, sigma)
    if quiet is not None:
        start, stop = quiet
        data[start:stop] = np.rint(rng.normal(0, 2, size=data[start:stop].shape))
    cfg, activated = build_cfg(n + ref.LATENCY + 2, changes)
    return Segment(valid, data, cfg, activated)


# -----------------------------------------------------------------------------
# Driving and checking
# -----------------------------------------------------------------------------


def pack_lanes(beat):
    return int.from_bytes(beat.astype(np.int8).tobytes(), "little")


def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack_fields(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def drive(dut, seg, c):
    live = c < seg.n
    dut.adc_valid_i.value = int(seg.valid[c]) if live else 0
    dut.ready_i.value = int(seg.ready[c]) if live else 1
    dut.adc_lanes_i.value = pack_lanes(seg.data[c]) if live else 0
    conf = seg.cfg[c]
    dut.fmt_i.value = conf["fmt"]
    dut.dc_en_i.value = conf["dc_en"]
    dut.agc_en_i.value = conf["agc_en"]
    dut.dc_shift_i.value = conf["dc_shift"]
    dut.agc_shift_i.value = conf["agc_shift"]
    dut.agc_gain_i.value = conf["agc_gain"]
    dut.agc_target_i.value = conf["agc_target"]
    dut.los_floor_i.value = conf["los_floor"]
    dut.los_count_i.value = conf["los_count"]
    dut.skew_i.value = pack_fields(conf["skew"], SKEW_W)
    dut.grad_pos_i.value = pack_fields(conf["grad_pos"], POS_W)
    dut.cfg_activated_i.value = int(seg.activated[c])


def drive_idle(dut):
    dut.adc_valid_i.value = 0
    dut.ready_i.value = 0
    dut.adc_lanes_i.value = 0
    dut.cfg_activated_i.value = 0
    dut.fmt_i.value = 0
    dut.dc_en_i.value = 0
    dut.agc_en_i.value = 0
    dut.dc_shift_i.value = 0
    dut.agc_shift_i.value = 0
    dut.agc_gain_i.value = 0
    dut.agc_target_i.value = 0
    dut.los_floor_i.value = 0
    dut.los_count_i.value = 0
    dut.skew_i.value = 0
    dut.grad_pos_i.value = 0


def sample_outputs(dut, s_len):
    valid = bool(int(dut.tag_valid_o.value))
    samples = None
    # Samples of invalid beats are unknown after reset and carry no meaning
    if valid:
        word = dut.samples_o.value.to_unsigned()
        raw = np.frombuffer(word.to_bytes(ref.LANES * s_len, "little"), dtype=np.int8)
        samples = raw.reshape(ref.LANES, s_len).astype(int)
    return {
        "valid": valid,
        "first": bool(int(dut.tag_first_o.value)),
        "fmt": int(dut.tag_fmt_o.value),
        "phase": int(dut.tag_phase_o.value),
        "slip": dut.tag_slip_o.value.to_unsigned(),
        "grad_pos": unpack_fields(dut.tag_grad_pos_o.value.to_unsigned(), POS_W, GRAD_MAX),
        "hold": bool(int(dut.tag_hold_o.value)),
        "los": bool(int(dut.tag_los_o.value)),
        "los_state": bool(int(dut.los_o.value)),
        "los_event": bool(int(dut.los_event_o.value)),
        "samples": samples,
    }


async def run_segment(dut, seg, s_len, stop=None):
    """Drives cycles 0 .. stop - 1 (all cycles and the pipeline tail if stop is
    None), starting in the phase where cycle 0 is to be driven. Returns the
    outputs seen in cycles 1 .. stop."""
    n_drive = seg.n + ref.LATENCY + 1 if stop is None else stop
    seen = {}
    for c in range(n_drive):
        drive(dut, seg, c)
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen[c + 1] = sample_outputs(dut, s_len)
        await FallingEdge(dut.clk)
    return seen


def check_segment(dut, seg, seen, label):
    taken = np.logical_and(seg.valid, seg.ready)
    expected, tags, in_force = ref.run(taken, seg.data.tolist(), seg.cfg, seg.activated)
    errors = []
    checked = 0
    for out_cycle in sorted(seen):
        got = seen[out_cycle]
        if out_cycle < len(in_force):
            want_los = in_force[out_cycle]
            want_event = want_los and not in_force[out_cycle - 1]
            if (got["los_state"], got["los_event"]) != (want_los, want_event):
                errors.append(f"cycle {out_cycle}: LOS {got['los_state']} event {got['los_event']}, "
                              f"expected {want_los} and {want_event}")
        t = out_cycle - ref.LATENCY
        if got["phase"] != 0 or got["slip"] != 0:
            errors.append(f"cycle {out_cycle}: phase {got['phase']} slip {got['slip']}")
        if t < 0:
            if got["valid"]:
                errors.append(f"cycle {out_cycle}: valid tag from before the first beat")
            continue
        if t >= seg.n:
            if got["valid"]:
                errors.append(f"cycle {out_cycle}: valid tag after the last beat")
            continue
        tag = tags[t]
        if got["valid"] != tag["valid"]:
            errors.append(f"beat {t}: valid {got['valid']} expected {tag['valid']}")
            continue
        if not tag["valid"]:
            if got["first"] or got["hold"] or got["los"]:
                errors.append(f"beat {t}: first, hold or loss set on an invalid beat")
            continue
        for field in ("first", "fmt", "grad_pos", "hold", "los"):
            if got[field] != tag[field]:
                errors.append(f"beat {t}: {field} {got[field]} expected {tag[field]}")
        want = np.array(expected[t])
        if not np.array_equal(got["samples"], want):
            lane, m = np.argwhere(got["samples"] != want)[0]
            errors.append(
                f"beat {t}: lane {lane} sample {m} is {got['samples'][lane][m]}, "
                f"expected {want[lane][m]}")
        checked += 1
    for line in errors[:20]:
        dut._log.error("%s: %s", label, line)
    assert not errors, f"{label}: {len(errors)} mismatches"
    dut._log.info("%s: %d valid beats checked bit-exact", label, checked)
    return checked


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    drive_idle(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def apply_reset(dut):
    dut.rst_n.value = 0
    drive_idle(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Skew changes under traffic. A new activation at t_a + 60 or t_a + 1 abandons
# the previous set, t_a + 127 is the last cycle that still abandons it and
# t_a + 128 the first that keeps it.
SCHEDULE = [
    (30, {"skew": (skew(3, 77), skew(0, 0), skew(31, 255), skew(7, 128)),
          "dc_shift": 4, "agc_shift": 6, "agc_target": 900}),
    (300, {"skew": (skew(1, 1), skew(2, 200), skew(0, 128), skew(17, 3)),
           "fmt": 1, "grad_pos": (5, 9, 1, 3, 7, 2, 0, 4)}),
    (360, {"skew": (skew(30, 17), skew(12, 99), skew(5, 250), skew(0, 64))}),
    (600, {"skew": (skew(4, 4), skew(4, 5), skew(4, 6), skew(4, 7)),
           "dc_en": 0, "agc_en": 0, "agc_gain": 700}),
    (727, {"skew": (skew(9, 190), skew(21, 33), skew(2, 0), skew(31, 1)),
           "dc_en": 1, "dc_shift": 0, "agc_gain": 300}),
    (900, {"skew": (skew(6, 111), skew(0, 255), skew(13, 13), skew(25, 140)),
           "agc_en": 1, "agc_shift": 0, "fmt": 0}),
    (1028, {"skew": (skew(0, 32), skew(31, 224), skew(16, 16), skew(8, 80)),
            "dc_shift": 31, "agc_shift": 1, "agc_target": 60000}),
    (1200, {"skew": (skew(2, 10), skew(3, 20), skew(4, 30), skew(5, 40)),
            "dc_shift": 6, "agc_shift": 9, "agc_target": 2000}),
    (1350, {"skew": (skew(11, 11), skew(22, 22), skew(1, 33), skew(4, 44))}),
    (1351, {"skew": (skew(31, 0), skew(0, 1), skew(19, 254), skew(6, 6)), "agc_shift": 31}),
]
SCHEDULE_CYCLES = 1500
# A weak input while the AGC target is high drives the gain to its ceiling
QUIET = (1040, 1190)


@cocotb.test()
async def test_traffic(dut):
    """Random traffic with gaps, DC and AGC programmed, skew changes."""
    s_len = sample_count(dut)
    rng = np.random.default_rng(SEED)
    seg = make_segment(rng, s_len, SCHEDULE_CYCLES, SCHEDULE,
                       offsets=(20, -15, 0, 45), sigma=30, quiet=QUIET)
    await start(dut)
    began = time.perf_counter()
    seen = await run_segment(dut, seg, s_len)
    elapsed = time.perf_counter() - began
    dut._log.info("P=%d: %d cycles in %.1f s, %.0f cycles/s", s_len // 2, len(seen),
                  elapsed, len(seen) / elapsed)
    check_segment(dut, seg, seen, "traffic")


# Cycles from an activation to the first beat that uses its skew set
SET_DELAY = 128


async def check_engine_idle(dut, cycles, label):
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = int(dut.u_ingest.engine_busy.value)
        write = int(dut.u_ingest.coef_we.value) | int(dut.u_ingest.int_we.value)
        assert not busy and not write, f"{label}: engine active in cycle {cycle} with no activation"
    await FallingEdge(dut.clk)


@cocotb.test()
async def test_engine_idle_after_reset(dut):
    """No set is computed and no bank is written before the first activation."""
    await start(dut)
    await check_engine_idle(dut, 2 * SET_DELAY, "after power-on reset")
    await apply_reset(dut)
    await check_engine_idle(dut, 2 * SET_DELAY, "after a second reset")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while the pipeline is full and the coefficient engine runs."""
    s_len = sample_count(dut)
    rng = np.random.default_rng(SEED + 1)
    first = make_segment(rng, s_len, 400,
                         [(20, {"skew": (skew(5, 60), skew(1, 2), skew(0, 0), skew(9, 9)),
                                "dc_shift": 3, "agc_shift": 5}),
                          (280, {"skew": (skew(7, 7), skew(8, 8), skew(9, 9), skew(10, 10)),
                                 "agc_en": 0, "agc_gain": 512})],
                         offsets=(10, 30, -40, 5), sigma=40)
    await start(dut)
    cut = 300
    seen = await run_segment(dut, first, s_len, stop=cut)
    before = check_segment(dut, first, seen, "before reset")
    assert before > 0

    # Rebuild the expectation from reset values for the second run
    await apply_reset(dut)
    second = make_segment(rng, s_len, 400,
                          [(100, {"skew": (skew(0, 200), skew(3, 3), skew(31, 31), skew(2, 2))})],
                          offsets=(-5, 0, 12, 60), sigma=25)
    seen = await run_segment(dut, second, s_len)
    check_segment(dut, second, seen, "after reset")


@cocotb.test()
async def test_beats_before_ready(dut):
    """Beats offered before the ready flop is set after the reset release are dropped."""
    s_len = sample_count(dut)
    rng = np.random.default_rng(SEED + 2)
    seg = make_segment(rng, s_len, 200, [(60, {"dc_shift": 3, "agc_shift": 5})],
                       offsets=(25, -30, 10, 0), sigma=30)
    seg.valid[:8] = True
    seg.ready[:3] = False
    seg.valid[90:94] = True
    seg.ready[90:92] = False
    await start(dut)
    seen = await run_segment(dut, seg, s_len)
    check_segment(dut, seg, seen, "before ready")


# -----------------------------------------------------------------------------
# Loss of signal
# -----------------------------------------------------------------------------

DEAD_CODES = (5, -7, 2, 9)
LOS_COUNT_RESET = 16


class BeatPlan:
    """Beats and gaps in arrival order, with named marks and config changes."""

    def __init__(self, rng, s_len):
        self.rng = rng
        self.s_len = s_len
        self.valid = []
        self.data = []
        self.marks = {}
        self.changes = []

    def mark(self, name):
        self.marks[name] = len(self.valid)

    def change(self, fields):
        self.changes.append((len(self.valid), fields))

    def put(self, beat, valid=True):
        self.valid.append(valid)
        self.data.append(beat)

    def live(self, count):
        for _ in range(count):
            self.put(np.rint(self.rng.normal(0, 30, size=(ref.LANES, self.s_len))))

    def dead(self, count, lanes=range(ref.LANES)):
        for _ in range(count):
            beat = np.rint(self.rng.normal(0, 30, size=(ref.LANES, self.s_len)))
            for lane in lanes:
                beat[lane] = DEAD_CODES[lane]
            self.put(beat)

    def gap(self, count):
        for _ in range(count):
            self.put(np.zeros((ref.LANES, self.s_len)), valid=False)

    def segment(self):
        n = len(self.valid)
        data = np.clip(np.array(self.data), -128, 127).astype(np.int64)
        cfg, activated = build_cfg(n + ref.LATENCY + 2, self.changes)
        return Segment(np.array(self.valid), data, cfg, activated)


def los_plan(rng, s_len):
    plan = BeatPlan(rng, s_len)
    plan.live(60)

    # one constant beat and a run one short of LOS_COUNT, neither sets
    plan.mark("single")
    plan.dead(1)
    plan.live(30)
    plan.dead(LOS_COUNT_RESET - 1)
    plan.live(30)

    plan.mark("dead")
    plan.dead(40)
    plan.mark("back")
    plan.live(40)

    # a run in one lane alone sets, and holds the live lanes too
    plan.mark("one_lane")
    plan.dead(30, lanes=(2,))
    plan.live(40)

    # a gap inside the run holds its count
    plan.mark("gap_run")
    plan.dead(10)
    plan.gap(6)
    plan.dead(10)
    plan.gap(3)
    plan.live(40)

    # LOS_COUNT 0 acts as 1, then a count of 3 with a broken run first
    plan.change({"los_count": 0})
    plan.live(6)
    plan.mark("count_1")
    plan.dead(3)
    plan.live(3)
    plan.change({"los_count": 3})
    plan.live(6)
    plan.mark("count_3")
    plan.dead(2)
    plan.live(1)
    plan.dead(4)
    plan.live(5)

    # LOS_FLOOR 0 turns the detector off
    plan.change({"los_floor": 0, "los_count": LOS_COUNT_RESET})
    plan.live(6)
    plan.mark("off")
    plan.dead(30)
    plan.change({"los_floor": 1})
    plan.live(30)
    return plan


def los_edges(in_force, rising):
    return [c for c in range(1, len(in_force)) if in_force[c] != in_force[c - 1]
            and in_force[c] == rising]


@cocotb.test()
async def test_loss_of_signal(dut):
    """Detector on at its reset values: dead and live stretches, one dead
    lane, a gap inside a run, LOS_COUNT 0 and 3, LOS_FLOOR 0."""
    s_len = sample_count(dut)
    plan = los_plan(np.random.default_rng(SEED + 2), s_len)
    seg = plan.segment()
    _, tags, in_force = ref.run(seg.valid, seg.data.tolist(), seg.cfg, seg.activated)

    # The stimulus must set and release where the runs say, by the reference
    sets = los_edges(in_force, True)
    releases = los_edges(in_force, False)
    marks = plan.marks
    dead_set = marks["dead"] + LOS_COUNT_RESET - 1 + ref.LOS_UPDATE + 1
    back_clear = marks["back"] + LOS_COUNT_RESET - 1 + ref.LOS_UPDATE + 1
    assert len(sets) == 5 and len(releases) == 5, (sets, releases)
    assert dead_set in sets and back_clear in releases, (sets, releases, dead_set, back_clear)
    single = tags[marks["single"]]
    assert single["hold"] and not single["los"], "a single low beat must be held without the loss"
    held = [t for t, tag in enumerate(tags) if tag["hold"]]

    await start(dut)
    seen = await run_segment(dut, seg, s_len)
    check_segment(dut, seg, seen, "loss of signal")
    dut._log.info("LOS set in cycles %s, released in %s, %d beats held", sets, releases, len(held))
