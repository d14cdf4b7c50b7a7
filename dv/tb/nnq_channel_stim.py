# =============================================================================
# nnq_channel_stim.py : channel scenarios, supervisor settings and checks
# =============================================================================

import dataclasses

import numpy as np

import bits
import channel
import nnq_model_sup as sup
from nnq_expect import LATENCY, freq_shift_reset

# -----------------------------------------------------------------------------
# Register settings
# -----------------------------------------------------------------------------

REG = {
    "CMD":          0x008,
    "IRQ_ENABLE":   0x014,
    "IRQ_RAW":      0x018,
    "STATUS":       0x00C,
    "CTRL":         0x040,
    "INGEST":       0x044,
    "STEP":         0x060,
    "CR":           0x088,
    "SUP_CTRL":     0x0A0,
    "LOCK_TH":      0x0A4,
    "UNLOCK_TH":    0x0A8,
    "SUP_TH":       0x0AC,
    "NORM_MAX":     0x0B0,
    "NORM_MIN":     0x0B4,
    "PWR_MIN":      0x0B8,
    "DISP_LIM":     0x0BC,
    "CNT_LOCK":     0x0C0,
    "CNT_UNLOCK":   0x0C4,
    "CNT_REBUILD":  0x0C8,
    "CNT_RECENTER": 0x0CC,
    "CNT_RST_DIV":  0x0D0,
    "CNT_RST_TMO":  0x0D4,
    "CNT_RST_SW":   0x0D8,
    "SUP_ERR":      0x0E0,
    "LOAD_TAP":     0x800,
    "LOAD_PHASE":   0x900,
}

COUNTERS = ("CNT_LOCK", "CNT_UNLOCK", "CNT_REBUILD", "CNT_RECENTER",
            "CNT_RST_DIV", "CNT_RST_TMO", "CNT_RST_SW")
LOCK_GAINED, LOCK_LOST, REBUILD, RECENTER, RST_DIV, RST_TMO, RST_SW = range(7)

CMD_COMMIT = 1
CMD_TAP_LOAD = 4

STATUS_LOCK = 1 << 1
RESTART_EVENTS = 0x70

# Cycles from a window's last beat to its decision in force
DECISION_EFFECT = 65
CTRL_BASE = 0x70
CTRL_16QAM = 1

QAM_SCALE = 57

# STEP written with the format. The reset value (STEP_ACQ 6) is the QPSK one.
# 16QAM acquires at STEP_ACQ 7, because the CMA misadjustment at 6 passes
# LOCK_TH, and tracks at STEP_TRK 9, because at 11 the equalizer is still
# converging long after lock and leaves isolated decision errors.
FORMAT_STEP = {
    bits.QPSK:  (16 << 16) | (11 << 8) | 6,
    bits.QAM16: (16 << 16) | (9 << 8) | 7,
}

# Loop and supervisor settings that converge on the test channel
SETTINGS = dict(
    ingest=(256 << 16) | (9 << 8) | 12,
    win_log2=7, lock_count=3, timeout=64, auto_en=1,
    lock_th=1_200_000, unlock_th=2_000_000,
    t_corr=128, t_det=16, t_walk=12,
    norm_max=524_288, norm_min=32_768, pwr_min=16_384,
)


def sup_ctrl(win_log2, lock_count, timeout, auto_en):
    return (timeout << 16) | (lock_count << 8) | (auto_en << 4) | win_log2


def setup_writes(P, fmt=bits.QPSK, **changes):
    """Register writes ending with a commit. FREQ_SHIFT is the build's reset
    value, which keeps the frequency average near 12,288 symbols."""
    s = dict(SETTINGS, cr=(QAM_SCALE << 8) | freq_shift_reset(P))
    s.update(changes)
    ctrl = CTRL_BASE | (CTRL_16QAM if fmt == bits.QAM16 else 0)
    step = [(REG["STEP"], FORMAT_STEP[fmt])] if fmt == bits.QAM16 else []
    return [
        (REG["CTRL"], ctrl),
        *step,
        (REG["INGEST"], s["ingest"]),
        (REG["CR"], s["cr"]),
        (REG["SUP_CTRL"], sup_ctrl(s["win_log2"], s["lock_count"], s["timeout"], s["auto_en"])),
        (REG["LOCK_TH"], s["lock_th"]),
        (REG["UNLOCK_TH"], s["unlock_th"]),
        (REG["SUP_TH"], (s["t_walk"] << 16) | (s["t_det"] << 8) | s["t_corr"]),
        (REG["NORM_MAX"], s["norm_max"]),
        (REG["NORM_MIN"], s["norm_min"]),
        (REG["PWR_MIN"], s["pwr_min"]),
        (REG["CMD"], CMD_COMMIT),
    ]


def format_switch_writes(fmt):
    """CTRL with the new format, then a commit; the commit is the last write."""
    ctrl = CTRL_BASE | (CTRL_16QAM if fmt == bits.QAM16 else 0)
    return [(REG["CTRL"], ctrl), (REG["CMD"], CMD_COMMIT)]


def singular_load_writes():
    """Tap load of both rows equal: wxx = wyx = center spike, d = 0."""
    writes = []
    for f in range(4):
        for k in range(15):
            word = 256 if (k == 7 and f in (0, 2)) else 0
            writes.append((REG["LOAD_TAP"] + 64 * f + 4 * k, word))
    writes.append((REG["LOAD_PHASE"], 0))
    writes.append((REG["CMD"], CMD_TAP_LOAD))
    return writes


def counter_reads():
    return [REG[name] for name in COUNTERS]

# -----------------------------------------------------------------------------
# Channel beats
# -----------------------------------------------------------------------------


def beats_of(link, P):
    lanes = channel.to_beats(link.lanes, P)
    return [lanes[:, b, :].astype(np.int64) for b in range(lanes.shape[1])]


def balanced_angles(seed, sections):
    """Random section angles that sum to zero, so a coupling is the whole rotation."""
    angles = np.random.default_rng(seed).uniform(-np.pi, np.pi, sections)
    return tuple(angles - angles.mean())

# -----------------------------------------------------------------------------
# Scenario and capture
# -----------------------------------------------------------------------------


@dataclasses.dataclass
class Scenario:
    name: str
    P: int
    link: channel.ChannelOutput
    setup: list                      # (addr, data) before the first beat
    entries: list                    # one per cycle, None for an idle cycle
    source: list                     # generated beat index of every valid entry
    ops: dict = dataclasses.field(default_factory=dict)   # entry -> [(addr, data)]
    info: dict = dataclasses.field(default_factory=dict)
    reads: dict = dataclasses.field(default_factory=dict)  # entry -> [addr], value of that cycle

    @property
    def beats(self):
        return len(self.source)


@dataclasses.dataclass
class Capture:
    """What a run produced, in model cycles (cycle 0 is the first out of reset)."""
    t0: int = 0                       # cycle of entry 0
    soft: list = dataclasses.field(default_factory=list)     # (2, P) complex per output beat
    bits: list = dataclasses.field(default_factory=list)     # (2, P)
    cycles: list = dataclasses.field(default_factory=list)   # output cycle
    locks: list = dataclasses.field(default_factory=list)    # model lock in that cycle
    polls: list = dataclasses.field(default_factory=list)    # (cycle, STATUS) read from the design
    reads: list = dataclasses.field(default_factory=list)    # (cycle of the value, addr, data)
    counters: list = None
    irq_raw: int = None
    model: object = None

    def soft_stream(self):
        return np.concatenate(self.soft, axis=1) if self.soft else np.zeros((2, 0), complex)

    def bit_stream(self):
        return np.concatenate(self.bits, axis=1) if self.bits else np.zeros((2, 0), np.int64)


def plain_entries(beats):
    return list(beats), list(range(len(beats)))


def with_dropouts(beats, drops):
    """Entries with beats lost at (first beat, count), idle for as many cycles."""
    entries, source, position = [], [], 0
    for start, lost in drops:
        entries.extend(beats[position:start])
        source.extend(range(position, start))
        entries.extend([None] * lost)
        position = start + lost
    entries.extend(beats[position:])
    source.extend(range(position, len(beats)))
    return entries, source


def run_model(scenario, model, drain=60, stop=None):
    """Plays a scenario into the model alone, as the testbench would.
    stop(model), when given, ends the run after the first cycle for which it holds."""
    capture = Capture(model=model)
    for addr, data in scenario.setup:
        model.apb_write(addr, data)
        model.step(False)
        model.step(False)
    capture.t0 = model.cycle
    zero = np.zeros(2 * scenario.P, dtype=np.int64)
    for index, entry in enumerate(scenario.entries + [None] * drain):
        for addr, data in scenario.ops.get(index, ()):
            model.apb_write(addr, data)
        t = model.cycle
        if entry is None:
            out = model.step(False, zero, zero, zero, zero)
        else:
            out = model.step(True, *entry)
        if out["valid"]:
            record(capture, t, out["soft"], out["bits"], model.state_at(t)[1])
        if stop is not None and stop(model):
            break
    capture.counters = model.counters()
    return capture


def record(capture, cycle, soft, hard, lock):
    soft = np.asarray(soft)
    capture.soft.append(soft[..., 0] + 1j * soft[..., 1])
    capture.bits.append(np.asarray(hard, dtype=np.int64).copy())
    capture.cycles.append(cycle)
    capture.locks.append(int(lock))

# -----------------------------------------------------------------------------
# Lock and events from the model logs
# -----------------------------------------------------------------------------


def lock_edges(model, first, last):
    """Cycles in first..last where lock rises and falls."""
    trace = np.frombuffer(bytes(model.state_trace[first:last + 1]), dtype=np.uint8) >> 3
    change = np.flatnonzero(np.diff(trace.astype(np.int64))) + 1
    rises = [first + int(i) for i in change if trace[i]]
    falls = [first + int(i) for i in change if not trace[i]]
    if trace.size and trace[0]:
        rises.insert(0, first)
    return rises, falls


def actions_between(model, first, last, kinds=None):
    return [a for a in model.actions
            if first <= a["cycle"] <= last and (kinds is None or a["kind"] in kinds)]


def decided_windows(model):
    return [d for d in model.decisions if "aborted_in" not in d]

# -----------------------------------------------------------------------------
# Polarization carried by each output, from the transmitted symbols
# -----------------------------------------------------------------------------

# An output carries a transmitted polarization when their normalized
# correlation reaches RHO_CARRY. Above 1/sqrt(2) it can carry only one.
RHO_CARRY = 0.75
POL_WINDOW = 384
POL_SUB = 32
POL_DELAYS = np.arange(-32, 33)


@dataclasses.dataclass
class PolWindow:
    first: int               # first output symbol
    rho: np.ndarray          # (2 rx, 2 tx) best correlation
    delay: np.ndarray        # (2 rx, 2 tx) delay of the best correlation
    carried: tuple           # tx polarization per output, -1 for none
    rotation: tuple          # absolute quadrant rotation per output, -1 for none

    @property
    def same(self):
        return self.carried[0] >= 0 and self.carried[0] == self.carried[1]

    @property
    def distinct(self):
        return min(self.carried) >= 0 and self.carried[0] != self.carried[1]


def polarization_windows(rx, tx, window=POL_WINDOW, sub=POL_SUB, delays=POL_DELAYS):
    """Correlates each output with both transmitted polarizations per window.

    rx[p, i] is output symbol i and tx[q, i] the transmitted symbol that the
    same index names, so rx[p, i] is expected near tx[q, i - delay]. Sub-block
    magnitudes are summed so that a slow residual phase does not cancel.
    """
    rx = np.asarray(rx)
    tx = np.asarray(tx)
    count = rx.shape[1] // window
    result = []
    for w in range(count):
        i = w * window + np.arange(window)
        index = i[None, :] - delays[:, None]
        inside = (index >= 0) & (index < tx.shape[1])
        index = np.clip(index, 0, tx.shape[1] - 1)
        rho = np.zeros((2, 2))
        best = np.zeros((2, 2), dtype=np.int64)
        for p in range(2):
            r = rx[p, i]
            pr = np.sum(np.abs(r) ** 2)
            for q in range(2):
                t = np.where(inside, tx[q][index], 0)
                pt = np.sum(np.abs(t) ** 2, axis=1)
                prod = (r[None, :] * np.conj(t)).reshape(len(delays), window // sub, sub)
                score = np.abs(prod.sum(axis=2)).sum(axis=1) / np.sqrt(np.maximum(pr * pt, 1e-30))
                k = int(np.argmax(score))
                rho[p, q] = score[k]
                best[p, q] = delays[k]
        carried = tuple(int(np.argmax(rho[p])) if rho[p].max() >= RHO_CARRY else -1 for p in range(2))
        result.append(PolWindow(w * window, rho, best, carried, (-1, -1)))
    return result


def quadrant_rotations(windows, rx, tx_quads):
    """Adds the dominant absolute quadrant rotation of every carried output."""
    rx_quads = bits.quadrant(rx.real, rx.imag)
    for win in windows:
        rotation = []
        for p in range(2):
            q = win.carried[p]
            if q < 0:
                rotation.append(-1)
                continue
            delay = win.delay[p, q]
            i = win.first + np.arange(POL_WINDOW)
            j = i - delay
            ok = (j >= 0) & (j < tx_quads.shape[1])
            diff = (rx_quads[p, i[ok]] - tx_quads[q, j[ok]]) % 4
            rotation.append(int(np.argmax(np.bincount(diff, minlength=4))))
        win.rotation = tuple(rotation)
    return windows


def tx_for_outputs(scenario, capture, what="tx_symbols"):
    """Transmitted values indexed like the captured output symbols."""
    P = scenario.P
    source = np.asarray(scenario.source[:len(capture.soft)], dtype=np.int64)
    index = (source[:, None] * P + np.arange(P)[None, :]).ravel()
    synthetic = index < 0
    data = getattr(scenario.link, what)
    picked = data[..., np.maximum(index, 0)].copy()
    picked[..., synthetic] = 0
    return picked


def analyse(scenario, capture):
    rx = capture.soft_stream()
    windows = polarization_windows(rx, tx_for_outputs(scenario, capture))
    return quadrant_rotations(windows, rx, tx_for_outputs(scenario, capture, "tx_quads"))


def window_locks(scenario, capture):
    """Per output symbol, the model lock in the cycle of its output beat."""
    return np.repeat(np.asarray(capture.locks, dtype=np.int64), scenario.P)


def check_never_same(scenario, capture, windows, failures):
    """Lock is never reported while both outputs carry one transmitted polarization."""
    P = scenario.P
    locks = window_locks(scenario, capture)
    cycles = np.repeat(np.asarray(capture.cycles, dtype=np.int64), P)
    polled = [(c, s) for c, s in capture.polls if s & STATUS_LOCK]
    bad = []
    for win in windows:
        if not win.same:
            continue
        span = slice(win.first, win.first + POL_WINDOW)
        first_cycle, last_cycle = cycles[span][0], cycles[span][-1]
        hit_poll = [c for c, _ in polled if first_cycle <= c <= last_cycle]
        if locks[span].any() or hit_poll:
            bad.append((int(win.first), int(first_cycle), win.carried, np.round(win.rho, 2).tolist()))
    if bad:
        failures.append(f"lock reported while both outputs carry one transmitted polarization in "
                        f"{len(bad)} windows, first (symbol, cycle, carried, rho) {bad[:3]}")
    return len([w for w in windows if w.same])


def first_distinct(windows, run=4):
    """First output symbol from which `run` windows in a row are distinct."""
    streak = 0
    for index, win in enumerate(windows):
        streak = streak + 1 if win.distinct else 0
        if streak == run:
            return windows[index - run + 1].first
    return None


def lock_symbol(scenario, capture):
    """Symbols from the first beat to the first cycle with lock, or None."""
    model = capture.model
    rises, _ = lock_edges(model, capture.t0, model.cycle - 1)
    if not rises:
        return None, None
    cycle = rises[0]
    return cycle, (cycle - capture.t0) * scenario.P


def bit_errors(scenario, capture, fmt, start, stop=None):
    """check_bits over output symbols start..stop on the transmitted values."""
    rx = capture.bit_stream()
    tx = tx_for_outputs(scenario, capture, "tx_values")
    if stop is not None:
        rx = rx[:, :stop]
        tx = tx[:, :stop]
    return bits.check_bits(rx, tx, fmt, start=start)


def output_symbol_at_cycle(scenario, capture, cycle):
    """Index of the first output symbol in a cycle at or after cycle."""
    cycles = np.asarray(capture.cycles)
    k = int(np.searchsorted(cycles, cycle))
    return k * scenario.P


def input_cycle_of_beat(scenario, capture, beat):
    """Cycle in which generated beat `beat` was presented."""
    entry = [i for i, e in enumerate(scenario.entries) if e is not None][scenario.source.index(beat)]
    return capture.t0 + entry

# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------

# Acquisition channel: DP-QPSK at 12 dB through 10 sections of 0.03-sample DGD
PMD = dict(snr_db=12.0, sections=10, dgd=0.03)

LOCK_TARGET = 100_000
DISTINCT_TARGET = 200_000
RELOCK_TARGET = 50_000

# Bit error ratio bounds after lock, as for the CMA test
BER_12DB = 1e-3
BER_20DB = 0.0
# Symbols after lock before bits are counted
BER_SETTLE = 10_000


def symbols_for(beats, P):
    return beats * P + P


def scenario_from(name, P, cfg, setup, beats=None, **info):
    link = channel.generate(cfg)
    generated = beats_of(link, P)
    if beats is not None:
        generated = generated[:beats]
    entries, source = plain_entries(generated)
    return Scenario(name, P, link, setup, entries, source, info=dict(info))


def lock_scenario(P, seed, symbols=LOCK_TARGET + 8_000):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, **PMD)
    return scenario_from("lock", P, cfg, setup_writes(P), fmt=bits.QPSK)


def singular_scenario(P, seed, symbols=DISTINCT_TARGET + 4_000):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, **PMD)
    return scenario_from("singular", P, cfg, singular_load_writes() + setup_writes(P), fmt=bits.QPSK)


def step_scenario(P, seed, step_deg, model_factory, after_lock_windows=2):
    """Rotation step placed in the first beat of a window after lock.

    A model run on the channel without the step finds the windows; the
    stream is the same up to the step, so the window phase holds.
    """
    plain = lock_scenario(P, seed, symbols=60_000)
    capture = run_model(plain, model_factory())
    lock_cycle, _ = lock_symbol(plain, capture)
    if lock_cycle is None:
        raise ValueError(f"seed {seed}: no lock before the rotation step")
    starts = [d["first_beat"] for d in decided_windows(capture.model)]
    window = 1 << SETTINGS["win_log2"]
    candidates = [c for c in starts if c >= lock_cycle + after_lock_windows * window]
    if not candidates:
        first = starts[-1] + window * (1 + after_lock_windows)
    else:
        first = candidates[0]
    step_beat = first - capture.t0
    step_symbol = step_beat * P + P // 2
    beats = step_beat + (RELOCK_TARGET + 12_000) // P
    cfg = channel.ChannelConfig(symbols=symbols_for(beats, P), seed=seed, step_symbol=step_symbol,
                                step_deg=step_deg, **PMD)
    return scenario_from(f"step_{step_deg:g}", P, cfg, setup_writes(P), beats=beats, fmt=bits.QPSK,
                         step_beat=step_beat, step_symbol=step_symbol, step_deg=step_deg)


def coupling_scenario(P, seed, symbols=LOCK_TARGET + 8_000):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, coupling_deg=45.0,
                                angles=balanced_angles(seed, PMD["sections"]), **PMD)
    return scenario_from("coupling45", P, cfg, setup_writes(P), fmt=bits.QPSK)


def dgd_scenario(P, seed, symbols=LOCK_TARGET + 8_000):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=12.0, sections=1, dgd=0.5,
                                angles=(np.deg2rad(35.0),))
    return scenario_from("dgd05", P, cfg, setup_writes(P), fmt=bits.QPSK)


def dropout_scenario(P, seed, model_factory, lost=150, symbols=LOCK_TARGET + 8_000):
    """Beats lost in the middle of the good windows that lead to lock."""
    plain = lock_scenario(P, seed, symbols=symbols)
    capture = run_model(plain, model_factory())
    lock_cycle, _ = lock_symbol(plain, capture)
    if lock_cycle is None:
        raise ValueError(f"seed {seed}: no lock without the dropout")
    window = 1 << SETTINGS["win_log2"]
    drop_beat = lock_cycle - capture.t0 - 2 * window
    entries, source = with_dropouts(beats_of(plain.link, P), [(drop_beat, lost)])
    return Scenario("dropout", P, plain.link, plain.setup, entries, source,
                    info=dict(fmt=bits.QPSK, drop_beat=drop_beat, lost=lost,
                              plain_lock=lock_cycle - capture.t0))


# Acquisition timeout of the dead-input run, in windows. It is short enough
# to fire several times inside the dead time unless the loss of signal holds it.
DEAD_TIMEOUT = 8

# Loss-of-signal run length at reset, in valid beats
LOS_COUNT_RESET = 16
IRQ_LOS = 1 << 8


def dead_scenario(P, seed, model_factory, dead_beats=1536, codes=(3, -2, 1, 4)):
    """Constant ADC codes after lock, then the signal returns."""
    window = 1 << SETTINGS["win_log2"]
    dead_at = 1000 + (seed % 4) * 37

    # A small build relocks in fewer symbols, so its run ends 2,000 beats after the return
    symbols = 60_000 + LOCK_TARGET if P >= 48 else (dead_at + 2_000) * P
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, **PMD)
    link = channel.generate(cfg)
    generated = beats_of(link, P)
    constant = np.repeat(np.asarray(codes, dtype=np.int64)[:, None], 2 * P, axis=1)
    entries = generated[:dead_at] + [constant.copy() for _ in range(dead_beats)] + generated[dead_at:]
    source = list(range(dead_at)) + [-1] * dead_beats + list(range(dead_at, len(generated)))
    setup = [(REG["IRQ_ENABLE"], IRQ_LOS)] + setup_writes(P, timeout=DEAD_TIMEOUT)
    return Scenario("dead", P, link, setup, entries, source,
                    info=dict(fmt=bits.QPSK, dead_at=dead_at, dead_beats=dead_beats, window=window))


def disp_limits(good_qpsk, keep_qpsk, good_16qam=94, keep_16qam=100):
    return (keep_16qam << 24) | (good_16qam << 16) | (keep_qpsk << 8) | good_qpsk


# Dispersion limits of the limits run: below the separated QPSK output (1.10
# to 1.13), the reset values, and the widest
LIMITS_LOW = disp_limits(64, 64)
LIMITS_RESET = disp_limits(77, 84)
LIMITS_WIDE = disp_limits(255, 255)


def limits_scenario(P, seed, model_factory):
    """Lock on the test channel under programmed dispersion limits.

    The run starts with limits below the separated state and raises them to
    the reset values three windows after the plain run locks. Once locked,
    the limits drop below the separated state again, and later rise to the
    widest values.
    """
    plain = lock_scenario(P, seed)
    capture = run_model(plain, model_factory())
    lock_cycle, _ = lock_symbol(plain, capture)
    if lock_cycle is None:
        raise ValueError(f"seed {seed}: no lock at the reset limits")
    window = 1 << SETTINGS["win_log2"]
    raised = lock_cycle - capture.t0 + 3 * window
    lowered = raised + 8 * window
    widened = lowered + 6 * window
    beats = widened + 8 * window
    cfg = channel.ChannelConfig(symbols=symbols_for(beats, P), seed=seed, **PMD)
    scenario = scenario_from("limits", P, cfg, setup_writes(P) + [
        (REG["DISP_LIM"], LIMITS_LOW), (REG["CMD"], CMD_COMMIT)], beats=beats, fmt=bits.QPSK,
        raised=raised, lowered=lowered, widened=widened, plain_lock=lock_cycle - capture.t0)
    # the commit completes in the cycle of the entry, the shadow write four cycles before
    for beat, limits in ((raised, LIMITS_RESET), (lowered, LIMITS_LOW), (widened, LIMITS_WIDE)):
        scenario.ops[beat - 4] = [(REG["DISP_LIM"], limits)]
        scenario.ops[beat] = [(REG["CMD"], CMD_COMMIT)]
    return scenario


def constant_beat(P, codes):
    return np.repeat(np.asarray(codes, dtype=np.int64)[:, None], 2 * P, axis=1)


def los_scenario(P, seed, model_factory):
    """Inputs on both sides of the loss-of-signal floor after lock: a dead
    run shorter than LOS_COUNT, a dead run with an input gap inside, one dead
    lane, beats alternating between dead and live around a dead run, and the
    signal back at the end."""
    link = channel.generate(channel.ChannelConfig(symbols=5_200 * P, seed=seed, **PMD))
    generated = beats_of(link, P)
    dead = constant_beat(P, (5, -7, 2, 9))
    entries, source, marks = [], [], {}
    position = [0]

    def live():
        index = position[0]
        position[0] += 1
        return index, generated[index]

    def put(name, items):
        marks[name] = len(entries)
        for index, beat in items:
            entries.append(beat)
            if beat is not None:
                source.append(index)

    def signal(count):
        return [live() for _ in range(count)]

    def dead_run(count):
        return [(-1, dead.copy()) for _ in range(count)]

    def alternate(count):
        return [(-1, dead.copy()) if i % 2 else live() for i in range(count)]

    def one_lane(count):
        items = []
        for _ in range(count):
            _, beat = live()
            beat = beat.copy()
            beat[0] = dead[0]
            items.append((-1, beat))
        return items

    put("start", signal(1200))
    put("short", dead_run(LOS_COUNT_RESET - 6))
    put("after_short", signal(400))
    put("gap", dead_run(10) + [(-1, None)] * 6 + dead_run(10))
    put("back1", signal(600))
    put("one_lane", one_lane(40))
    put("back2", signal(600))
    put("alternate1", alternate(300))
    put("dead", dead_run(40))
    put("alternate2", alternate(300))
    put("back3", signal(900))
    setup = [(REG["IRQ_ENABLE"], IRQ_LOS)] + setup_writes(P)
    return Scenario("los", P, link, setup, entries, source, info=dict(fmt=bits.QPSK, marks=marks))


# The gain loop moves by about 14 / 65536 per beat at P = 4 on a 3 LSB input,
# so 4,000 beats take it from 1.0 to about 1.85 on its way to 10.7
WEAK_GAIN = 1.5


def weak_scenario(P, seed, rms=3.0, symbols=4_000 * 4):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, rms_lsb=rms, **PMD)
    scenario = scenario_from("weak", P, cfg, setup_writes(P), fmt=bits.QPSK, rms=rms)
    return scenario


SWITCH_SNR = 22.0


def switch_scenario(P, seed, first=700, second=1500, beats=2300):
    """QPSK locked, 16QAM from beat `first`, QPSK again from beat `second`.

    STEP is written with the format. The commit is completed in the cycle
    before the switching beat, so that beat is the first one tagged with the
    new format.
    """
    cfg = channel.ChannelConfig(symbols=symbols_for(beats, P), seed=seed, snr_db=SWITCH_SNR,
                                sections=10, dgd=0.03, fmt=bits.QPSK,
                                format_switches=((first * P, bits.QAM16), (second * P, bits.QPSK)))
    scenario = scenario_from("switch", P, cfg, setup_writes(P), beats=beats,
                             fmt=None, first=first, second=second)
    for beat, fmt in ((first, bits.QAM16), (second, bits.QPSK)):
        writes = [(REG["STEP"], FORMAT_STEP[fmt])] + format_switch_writes(fmt)
        for offset, write in enumerate(writes):
            scenario.ops.setdefault(beat - 1 - 4 * (len(writes) - 1 - offset), []).append(write)
    return scenario


WALK_SNR = 20.0
WALK_PPM = 10.0

# A first-order tap loop lags a clock walk by rate / step, so the walk runs at
# the tracking step that the specification gives for 10 ppm at P = 48
WALK_STEP = (16 << 16) | (7 << 8) | 8


def walk_scenario(P, seed, ppm=WALK_PPM, symbols=288_000):
    """A sampling-clock offset walks the taps until re-centering fires."""
    beats = symbols // P
    cfg = channel.ChannelConfig(symbols=symbols_for(beats, P), seed=seed, clock_ppm=ppm,
                                freq_offset_hz=200e6, snr_db=WALK_SNR, sections=PMD["sections"],
                                dgd=PMD["dgd"])
    setup = setup_writes(P)
    setup.insert(len(setup) - 1, (REG["STEP"], WALK_STEP))
    return scenario_from("walk", P, cfg, setup, beats=beats, fmt=bits.QPSK, ppm=ppm)


QAM_SNR = 22.0
BER_QAM = 1e-3


def qam_scenario(P, seed, symbols=120_000):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=QAM_SNR, sections=10, dgd=0.03,
                                fmt=bits.QAM16)
    return scenario_from("qam", P, cfg, setup_writes(P, fmt=bits.QAM16), fmt=bits.QAM16)


# 16QAM rotation step under lock. The channel carries PRBS31 on both
# polarizations, a carrier offset of 1e-4 turn and Wiener phase noise of
# 1e-4 rad rms per sample (50 GS/s).
POLSTEP = dict(fmt=bits.QAM16, payload="prbs31", snr_db=QAM_SNR, sections=10, dgd=0.03,
               freq_offset_hz=1e-4 * 50e9, linewidth_hz=(1e-4) ** 2 * 50e9 / (2 * np.pi))
POLSTEP_CTRL = CTRL_BASE | CTRL_16QAM
POLSTEP_WINDOW = 128                # WIN_LOG2 at reset
POLSTEP_AFTER_LOCK = 600
POLSTEP_TAIL = 8_000

# Channel length, enough for lock, the step and the relock target
POLSTEP_SYMBOLS = {4: 130_000, 48: 170_000}


def polstep_setup():
    """CTRL and the 16QAM step word, then a commit; every other register keeps its reset value."""
    return [(REG["CTRL"], POLSTEP_CTRL), (REG["STEP"], FORMAT_STEP[bits.QAM16]),
            (REG["CMD"], CMD_COMMIT)]


def polstep_scenario(P, seed, step_deg, model_factory):
    """Rotation step of the center section in the first beat of the first
    window that starts POLSTEP_AFTER_LOCK beats or more after lock.

    A model run on the channel without the step finds lock and the windows.
    The stepped channel carries the same symbols and noise, and its beats
    replace the plain ones from the beat that holds the step, so the stream
    before the step is the one of the model run.
    """
    symbols = POLSTEP_SYMBOLS.get(P, POLSTEP_SYMBOLS[48])
    plain_link = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, **POLSTEP))
    plain_beats = beats_of(plain_link, P)
    plain = Scenario("polstep_plain", P, plain_link, polstep_setup(), *plain_entries(plain_beats))
    model = model_factory()
    capture = run_model(plain, model, stop=lambda m: m.state_at(m.cycle - 1)[1] == 1)
    lock_cycle, _ = lock_symbol(plain, capture)
    if lock_cycle is None:
        raise ValueError(f"seed {seed}: no lock before the rotation step")
    window = POLSTEP_WINDOW
    start = decided_windows(model)[-1]["first_beat"]
    first = start + window * -(-(lock_cycle + POLSTEP_AFTER_LOCK - start) // window)
    step_beat = first - capture.t0
    step_symbol = step_beat * P + P // 2
    beats = step_beat + (RELOCK_TARGET + POLSTEP_TAIL) // P
    if beats > len(plain_beats):
        raise ValueError(f"seed {seed}: lock at beat {lock_cycle - capture.t0} leaves no room for "
                         f"the relock target")
    link = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, step_symbol=step_symbol,
                                                  step_deg=step_deg, **POLSTEP))
    entries = plain_beats[:step_beat] + beats_of(link, P)[step_beat:beats]
    return Scenario(f"polstep_{step_deg:g}", P, link, polstep_setup(), entries, list(range(beats)),
                    info=dict(fmt=bits.QAM16, step_beat=step_beat, step_symbol=step_symbol,
                              step_deg=step_deg, plain_lock=lock_cycle - capture.t0))


# Supervisor states in STATUS [6:4]
STATE_ACQUIRE = 0
STATE_TRACK = 1

ACTION_STATE = {"rebuild": 2, "recenter": 3, "restart": 4}

# Beats lost with the window that a re-center aborts, with a valid beat in every cycle
RECENTER_ABORT = 57
LOCK_COUNT = 3

# The walk centroid of the rotation step channel stays below a tenth of the
# reset threshold (12, 0.75 tap), so the walk case commits T_WALK 0 for the
# decision of one window of the relock alone. Each commit completes
# WALK_COMMIT_DELAY cycles after the decision before, clear of the reads
# around it.
T_WALK_RESET = 12
WALK_FORCED = 0
WALK_COMMIT_DELAY = 16

# Windows run after the expected relock of a shortened walk case
WALK_TAIL_WINDOWS = 8


def status_state(status):
    return (status >> 4) & 7


def relock_by_rule(decisions, step_cycle, lock_count):
    """Replays the decision rules on the conditions of every window decided
    from the step on, locked at the step and with AUTO_EN set. Returns one
    entry per decision, with the cycle of its effect, the state and good
    count it met, its action and the lock that follows it."""
    state, count = STATE_TRACK, 0
    replay = []
    for d in decisions:
        if d["first_beat"] < step_cycle:
            continue
        cond = d["conditions"]
        action = None
        if cond["diverged"]:
            action = "restart"
        elif cond["singular"]:
            action = "rebuild"
        elif cond["walked"]:
            action = "recenter"
        met = count
        before = state
        if state == STATE_ACQUIRE and action in (None, "recenter"):
            count = count + 1 if cond["good"] else 0
            if count >= lock_count:
                state, count = STATE_TRACK, 0
        elif state == STATE_TRACK and action is None and cond["bad"]:
            state = STATE_ACQUIRE
        if action in ("restart", "rebuild"):
            state, count = STATE_ACQUIRE, 0
        replay.append(dict(cycle=d["cycle"] + 1, first=d["first_beat"], last=d["last_beat"],
                           win_log2=d["win_log2"], state=before, met=met, good=cond["good"],
                           action=action, lock=state == STATE_TRACK))
    return replay


def walk_of_relock(replay, lock_count):
    """The first re-center made in ACQUIRE at a good count of one or more
    and counted toward the relock that follows, with that relock and the
    windows counted for it, or None."""
    for index, entry in enumerate(replay):
        if not (entry["state"] == STATE_ACQUIRE and entry["action"] == "recenter"
                and entry["met"] >= 1 and entry["good"]):
            continue
        first = index - entry["met"]
        last = first + lock_count - 1
        if last >= len(replay) or not replay[last]["lock"]:
            return None
        counted = replay[first:last + 1]
        if any(e["state"] != STATE_ACQUIRE or not e["good"] or e["action"] not in (None, "recenter")
               for e in counted) or any(e["lock"] for e in counted[:-1]):
            return None
        return dict(recenter=entry["cycle"], lock=replay[last]["cycle"], counted=counted,
                    met=entry["met"])
    return None


def relock_cycle_by_timing(counted):
    """Effect cycle of the lock decision from the first counted window's first
    beat: LOCK_COUNT windows, 57 beats for every re-center before the last
    decision, and the evaluation offset."""
    first = counted[0]
    aborts = sum(e["action"] == "recenter" for e in counted[:-1])
    beats = sum(1 << e["win_log2"] for e in counted)
    return first["first"] + beats + RECENTER_ABORT * aborts + DECISION_EFFECT - 1


def polwalk_scenario(P, seed, step_deg, model_factory, shorten=False):
    """The rotation step of polstep_scenario with a re-center forced in
    ACQUIRE between good windows of the relock.

    A model run of the plain step finds the good windows that lead to the
    relock. T_WALK is committed as 0 after the decision of the first of them
    and back to its reset value after the decision of the second, so the
    second is walked whatever its centroid. A second model run finds the
    re-centers and the relock, and STATUS is read around each of them, with
    CNT_RECENTER on both sides. With shorten the run ends WALK_TAIL_WINDOWS
    windows after the relock.
    """
    scenario = polstep_scenario(P, seed, step_deg, model_factory)
    scenario.name = f"polwalk_{step_deg:g}"
    lock_count = LOCK_COUNT

    # good windows of the plain relock
    model = model_factory()
    step_cycle = model.cycle + 2 * len(scenario.setup) + scenario.info["step_beat"]
    capture = run_model(scenario, model, stop=until_relock(step_cycle))
    assert capture.t0 + scenario.info["step_beat"] == step_cycle
    plain = relock_run(relock_by_rule(decided_windows(capture.model), step_cycle, lock_count),
                       lock_count)
    if plain is None:
        raise ValueError(f"seed {seed}, {step_deg:g} degrees: no relock of {lock_count} good "
                         f"windows to place a re-center in")
    for decision, t_walk in ((plain[0], WALK_FORCED), (plain[1], T_WALK_RESET)):
        entry = decision["cycle"] - capture.t0 + WALK_COMMIT_DELAY
        scenario.ops[entry - 4] = [(REG["SUP_TH"], sup_th(t_walk))]
        scenario.ops[entry] = [(REG["CMD"], CMD_COMMIT)]

    # the relock with the forced walk
    capture = run_model(scenario, model_factory(), stop=until_relock(step_cycle))
    replay = relock_by_rule(decided_windows(capture.model), step_cycle, lock_count)
    walk = walk_of_relock(replay, lock_count)
    if walk is None or walk["recenter"] != plain[1]["cycle"]:
        raise ValueError(f"seed {seed}, {step_deg:g} degrees: the forced walk gives no re-center "
                         f"in ACQUIRE between good windows, decisions (cycle, state, good count "
                         f"met, good, action) {replay_text(replay, capture.t0)}")
    if shorten:
        beats = min(scenario.beats, walk["lock"] - capture.t0 + WALK_TAIL_WINDOWS * POLSTEP_WINDOW)
        scenario.entries = scenario.entries[:beats]
        scenario.source = scenario.source[:beats]

    # STATUS around every re-center and the relock, CNT_RECENTER outside them
    marks = [e["cycle"] - capture.t0 for e in walk["counted"] if e["action"] == "recenter"]
    relock = walk["lock"] - capture.t0
    status = sorted({m + k for m in marks + [relock] for k in (-3, 0, 3)})
    scenario.reads = {entry: [REG["STATUS"]] for entry in status}
    for entry in (marks[0] - 6, max(marks + [relock]) + 6):
        scenario.reads[entry] = [REG["CNT_RECENTER"]]
    scenario.info.update(walk=dict(walk, recenters=marks, relock=relock), lock_count=lock_count,
                         relock_recenters=marks)
    return scenario


def until_relock(step_cycle):
    """Stop condition of a model run: lock set again after it was lost after the step."""
    lost = [False]

    def stop(model):
        lock = model.state_at(model.cycle - 1)[1]
        if model.cycle - 1 > step_cycle and not lock:
            lost[0] = True
        return lost[0] and lock == 1
    return stop


def sup_th(t_walk, t_det=16, t_corr=128):
    return (t_walk << 16) | (t_det << 8) | t_corr


def relock_run(replay, lock_count):
    """The decisions that count the good windows of the first relock."""
    for index, entry in enumerate(replay):
        if entry["state"] == STATE_ACQUIRE and entry["lock"]:
            first = index - lock_count + 1
            return replay[first:index + 1] if first >= 0 else None
    return None


def replay_text(replay, t0, count=12):
    return [(e["cycle"] - t0, e["state"], e["met"], int(e["good"]), e["action"])
            for e in replay[:count]]


def status_by_rule(replay, cycle):
    """(state, LOCK) of STATUS in a cycle, from the replayed decisions."""
    state, lock = STATE_TRACK, True
    for entry in replay:
        if entry["cycle"] > cycle:
            break
        lock = entry["lock"]
        if entry["cycle"] == cycle and entry["action"] is not None:
            state = ACTION_STATE[entry["action"]]
        else:
            state = STATE_TRACK if lock else STATE_ACQUIRE
    return state, lock


PHASES_RAD = (0.10, 0.30, -0.55, 0.75)


# Blind 16QAM convergence takes longer than QPSK without noise
PHASE_SYMBOLS = {bits.QPSK: 24_000, bits.QAM16: 48_000}
PHASE_SETTLE = {bits.QPSK: 8_000, bits.QAM16: 30_000}


def phase_scenario(P, seed, fmt, phase_rad, symbols=None):
    symbols = symbols or PHASE_SYMBOLS[fmt]
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, fmt=fmt, sections=2, dgd=0.03,
                                carrier_phase_rad=phase_rad)
    return scenario_from(f"phase_{fmt}_{phase_rad:g}", P, cfg, setup_writes(P, fmt=fmt),
                         fmt=fmt, phase=phase_rad)

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


# Mixed outputs under a window length lowered in mid-window: frozen center
# spikes on an equal-power coupling, every threshold open but the dispersion
# test, and WIN_LOG2 lowered from 7 to 6 by a commit in the cycle of entry
# LOWERED_AT, when the first window has counted about 100 beats (beats are
# counted 20 cycles after they arrive)
LOWERED_AT = 120
LOWERED_WINDOWS = 5
CTRL_FREEZE = 1 << 1


def lowered_scenario(P, seed):
    first, second = 1 << 7, 1 << 6
    beats = first + LOWERED_WINDOWS * second
    cfg = channel.ChannelConfig(symbols=symbols_for(beats, P), seed=seed, snr_db=20.0,
                                coupling_deg=45.0)
    setup = setup_writes(P, win_log2=7, lock_count=1, auto_en=0, lock_th=0xFFFFFFFF,
                         unlock_th=0xFFFFFFFF)
    setup.insert(-1, (REG["CTRL"], CTRL_BASE | CTRL_FREEZE))
    scenario = scenario_from("lowered", P, cfg, setup, beats=beats, fmt=bits.QPSK,
                             lowered_at=LOWERED_AT)
    scenario.ops[LOWERED_AT - 4] = [(REG["SUP_CTRL"], sup_ctrl(6, 1, SETTINGS["timeout"], 0))]
    scenario.ops[LOWERED_AT] = [(REG["CMD"], CMD_COMMIT)]
    return scenario


class Verdict:
    def __init__(self, scenario, capture):
        self.scenario = scenario
        self.capture = capture
        self.failures = []
        self.notes = []
        self.windows = analyse(scenario, capture)

    def fail(self, text):
        self.failures.append(text)

    def note(self, text):
        self.notes.append(text)

    @property
    def model(self):
        return self.capture.model

    def cycle_of_entry(self, entry):
        return self.capture.t0 + entry

    def symbols_since(self, entry, cycle):
        return (cycle - self.cycle_of_entry(entry)) * self.scenario.P


def events_after(model, cycle, kinds):
    return actions_between(model, cycle, model.cycle, kinds)


def check_common(v):
    s, c = v.scenario, v.capture
    same = check_never_same(s, c, v.windows, v.failures)
    v.note(f"{len(v.windows)} polarization windows, {same} with both outputs on one polarization")
    if len(c.soft) != s.beats:
        v.fail(f"{len(c.soft)} output beats for {s.beats} valid input beats")

    # Without a clock offset nothing walks, and a re-center would slip a
    # symbol. A dead input runs the gain up, the signal returns overdriven and
    # the taps can settle off center, so a re-center from the dead input to the
    # first lock after it is part of that recovery. The walk case of the
    # rotation step expects re-centers in ACQUIRE during its relock.
    if s.link.config.clock_ppm == 0:
        recenters = actions_between(c.model, c.t0, c.model.cycle, ("recenter",))
        if "dead_at" in s.info:
            dead = c.t0 + s.info["dead_at"]
            back = dead + s.info["dead_beats"]
            rises = [r for r in lock_edges(c.model, back, c.model.cycle - 1)[0] if r > back]
            end = rises[0] if rises else c.model.cycle
            recovery = [a["cycle"] for a in recenters if dead <= a["cycle"] < end]
            if recovery:
                v.note(f"re-centers at cycles {recovery} in the recovery from the dead input")
            recenters = [a for a in recenters if a["cycle"] not in recovery]
        if "relock_recenters" in s.info:
            relock = {c.t0 + entry for entry in s.info["relock_recenters"]}
            expected = [a["cycle"] for a in recenters if a["cycle"] in relock]
            v.note(f"re-centers at cycles {expected} in ACQUIRE during the relock")
            recenters = [a for a in recenters if a["cycle"] not in relock]
        if recenters:
            v.fail(f"re-centers at cycles {[a['cycle'] for a in recenters]} without a clock offset")


def check_lock_within(v, limit, entry=0, what="lock"):
    """Lock reported within `limit` symbols of entry; returns its cycle."""
    rises, _ = lock_edges(v.model, v.cycle_of_entry(entry), v.model.cycle - 1)
    if not rises:
        v.fail(f"{what}: no lock within the run")
        return None
    symbols = v.symbols_since(entry, rises[0])
    v.note(f"{what}: lock after {symbols} symbols (cycle {rises[0]})")
    if symbols > limit:
        v.fail(f"{what}: lock after {symbols} symbols, target {limit}")
    return rises[0]


def check_no_restart(v, since):
    restarts = events_after(v.model, since, ("restart",))
    if restarts:
        v.fail(f"restart at cycles {[a['cycle'] for a in restarts]}")


def check_ber(v, fmt, start, bound, stop=None):
    found = bit_errors(v.scenario, v.capture, fmt, start, stop)
    errors = sum(a.errors for a in found)
    count = sum(a.bits for a in found)
    v.note(f"bits from symbol {start}: {errors} errors in {count}, "
           f"tx polarizations {[a.tx_pol for a in found]}, delays {[a.delay for a in found]}")
    if not bits.distinct(found):
        v.fail("bit alignment puts both outputs on one transmitted polarization")
    if count == 0 or errors > bound * count:
        v.fail(f"{errors} bit errors in {count} bits from symbol {start}, bound {bound:g}")
    return found


def evaluate_lock(v):
    lock = check_lock_within(v, LOCK_TARGET)
    check_no_restart(v, v.capture.t0)
    if lock is not None:
        start = output_symbol_at_cycle(v.scenario, v.capture, lock) + BER_SETTLE
        if start < len(v.capture.soft) * v.scenario.P - 4096:
            check_ber(v, bits.QPSK, start, BER_12DB)


def evaluate_singular(v):
    s, c = v.scenario, v.capture
    distinct = first_distinct(v.windows)
    if distinct is None or distinct > DISTINCT_TARGET:
        v.fail(f"outputs not distinct within {DISTINCT_TARGET} symbols (first distinct {distinct})")
    else:
        v.note(f"outputs distinct from symbol {distinct}")
    rises, _ = lock_edges(v.model, c.t0, v.model.cycle - 1)
    if rises and distinct is not None:
        lock_symbol_index = output_symbol_at_cycle(s, c, rises[0])
        v.note(f"lock at output symbol {lock_symbol_index} (cycle {rises[0]})")
        if lock_symbol_index < distinct:
            v.fail(f"lock at output symbol {lock_symbol_index}, before the outputs were distinct "
                   f"at {distinct}")
    elif rises:
        v.fail("lock reported although the outputs never became distinct")
    else:
        v.note("no lock in the run")
    v.note(f"actions {[(a['kind'], a['cycle']) for a in v.model.actions]}")


def evaluate_step(v):
    s, c = v.scenario, v.capture
    step_cycle = v.cycle_of_entry(s.info["step_beat"])
    rises, falls = lock_edges(v.model, c.t0, v.model.cycle - 1)
    if not rises or rises[0] >= step_cycle:
        v.fail("not locked before the rotation step")
        return
    windows = decided_windows(v.model)
    boundary = [d for d in windows if d["first_beat"] == step_cycle]
    if not boundary:
        v.fail(f"the step beat (cycle {step_cycle}) does not start a window")
    lost = [f for f in falls if f > step_cycle]
    if lost:
        back = [r for r in rises if r > lost[0]]
        if not back:
            v.fail(f"lock lost at cycle {lost[0]} after the step and not regained")
        else:
            symbols = (back[0] - step_cycle) * s.P
            v.note(f"{s.info['step_deg']} degrees: lock lost at +{(lost[0] - step_cycle) * s.P}, "
                   f"back after {symbols} symbols")
            if symbols > RELOCK_TARGET:
                v.fail(f"relock after {symbols} symbols, target {RELOCK_TARGET}")
    else:
        v.note(f"{s.info['step_deg']} degrees: lock held through the step")
    if not v.model.lock:
        v.fail("not locked at the end of the run")
    check_no_restart(v, c.t0)


def evaluate_plain(v):
    lock = check_lock_within(v, LOCK_TARGET)
    check_no_restart(v, v.capture.t0)
    if lock is not None:
        start = output_symbol_at_cycle(v.scenario, v.capture, lock) + BER_SETTLE
        check_ber(v, v.scenario.info["fmt"], start, BER_12DB)


def evaluate_dropout(v):
    s, c = v.scenario, v.capture
    drop_entry = s.info["drop_beat"]
    resume_entry = drop_entry + s.info["lost"]
    check_no_restart(v, c.t0)
    lock = check_lock_within(v, LOCK_TARGET)
    if lock is not None and lock < v.cycle_of_entry(resume_entry):
        v.fail("lock came before the dropout, so the dropout was not mid-acquisition")
    # same mapping on both sides of the dropout
    boundary = drop_entry * s.P
    before = [w for w in v.windows if w.first + POL_WINDOW <= boundary][-1:]
    after = [w for w in v.windows if w.first >= boundary][:1]
    if not before or not after:
        v.fail("no polarization windows around the dropout")
    else:
        sides = [(w.carried, w.rotation, [int(w.delay[p, q]) for p, q in enumerate(w.carried)])
                 for w in before + after]
        v.note(f"last window before and first after the dropout: {sides}")
        if sides[0] != sides[1] or min(before[0].carried) < 0:
            v.fail(f"outputs change polarization, quadrant or delay across the dropout: {sides}")
    resets = [d for d in v.model.decisions if "aborted_in" in d]
    if resets:
        v.fail(f"windows aborted at cycles {[d['aborted_in'] for d in resets]}")


def evaluate_dead(v):
    s, c = v.scenario, v.capture
    dead = v.cycle_of_entry(s.info["dead_at"])
    back = v.cycle_of_entry(s.info["dead_at"] + s.info["dead_beats"])
    rises, falls = lock_edges(v.model, c.t0, v.model.cycle - 1)
    if not rises or rises[0] >= dead:
        v.fail("not locked before the input went dead")
        return
    lost = [f for f in falls if dead <= f < back]
    if not lost:
        v.fail("lock not lost while the input was dead")
    else:
        v.note(f"lock lost {(lost[0] - dead) * s.P} symbols after the input went dead")
    again = [r for r in rises if r > back]
    actions = actions_between(v.model, dead, again[0] if again else v.model.cycle)
    if actions:
        v.fail(f"actions {[(a['kind'], (a['cycle'] - dead) * s.P) for a in actions]} (symbols "
               f"after the input went dead) before lock returned")
    if not again:
        v.fail("lock did not return with the signal")
    else:
        v.note(f"lock back {(again[0] - back) * s.P} symbols after the signal returned")
        if (again[0] - back) * s.P > RELOCK_TARGET:
            v.fail(f"lock back after {(again[0] - back) * s.P} symbols, target {RELOCK_TARGET}")
    if not v.model.lock:
        v.fail("not locked at the end of the run")
    for w in v.windows:
        if w.first >= output_symbol_at_cycle(s, c, again[0] if again else back) and w.same:
            v.fail("outputs on one polarization after the signal returned")
            break


def evaluate_limits(v):
    s, c, model = v.scenario, v.capture, v.model
    window = 1 << SETTINGS["win_log2"]
    phases = [("low", 0, LIMITS_LOW), ("reset", s.info["raised"], LIMITS_RESET),
              ("lowered", s.info["lowered"], LIMITS_LOW), ("wide", s.info["widened"], LIMITS_WIDE)]
    rises, falls = lock_edges(model, c.t0, model.cycle - 1)
    v.note(f"plain run locks at beat {s.info['plain_lock']}, lock rises at beats "
           f"{[r - c.t0 for r in rises]}, falls at {[f - c.t0 for f in falls]}")

    # every decided window against the limits in force at its decision
    decided = [d for d in decided_windows(model) if d["cycle"] >= c.t0]
    for d in decided:
        entry = d["cycle"] - c.t0
        limits = [p[2] for p in phases if p[1] <= entry][-1]
        disp = max(sup.dispersion_count(d["QX"], d["PX"], d["win_log2"], model.G),
                   sup.dispersion_count(d["QY"], d["PY"], d["win_log2"], model.G))
        good, keep = limits & 0xFF, (limits >> 8) & 0xFF
        # a commit is active from the next valid beat, so a decision next to it is left out
        if min(abs(entry - p[1]) for p in phases[1:]) <= 3:
            continue
        if d["conditions"]["mixed"] != (disp > good) or d["conditions"]["mixed_keep"] != (disp > keep):
            v.fail(f"window decided at beat {entry}: dispersion {disp}, limits {good} and {keep}, "
                   f"mixed {d['conditions']['mixed']} and {d['conditions']['mixed_keep']}")
            break
    counts = [max(sup.dispersion_count(d["QX"], d["PX"], d["win_log2"], model.G),
                  sup.dispersion_count(d["QY"], d["PY"], d["win_log2"], model.G))
              for d in decided if d["cycle"] - c.t0 > s.info["plain_lock"]]
    if counts:
        v.note(f"dispersion counts after the plain lock {min(counts)} to {max(counts)}")

    # lock follows the limits, LOCK_COUNT good windows after each change
    bound = (SETTINGS["lock_count"] + 2) * window + 64
    lock = [r - c.t0 for r in rises]
    loss = [f - c.t0 for f in falls]
    if any(r < s.info["raised"] for r in lock):
        v.fail("lock under limits below the separated state")
    gained = [r for r in lock if s.info["raised"] < r < s.info["lowered"]]
    if not gained or gained[0] - s.info["raised"] > bound:
        v.fail(f"no lock within {bound} beats of the reset limits (rises {lock})")
    lost = [f for f in loss if s.info["lowered"] < f < s.info["widened"]]
    if not lost or lost[0] - s.info["lowered"] > 2 * window + 64:
        v.fail(f"lock not lost within two windows of the lowered limits (falls {loss})")
    if any(s.info["lowered"] < r < s.info["widened"] for r in lock):
        v.fail("lock regained under the lowered limits")
    back = [r for r in lock if r > s.info["widened"]]
    if not back or back[0] - s.info["widened"] > bound:
        v.fail(f"no lock within {bound} beats of the widest limits (rises {lock})")
    if not model.lock:
        v.fail("not locked at the end of the run")
    actions = actions_between(model, c.t0, model.cycle)
    if actions:
        v.fail(f"actions {[(a['kind'], a['cycle'] - c.t0) for a in actions]} in the run")


def evaluate_los(v):
    """Loss-of-signal changes against the input, from the probe's trace."""
    marks = v.scenario.info["marks"]
    changes = v.scenario.info.get("los_changes")
    if changes is None:
        v.fail("no loss-of-signal trace")
        return
    expected = [("set", "gap"), ("clear", "back1"), ("set", "one_lane"), ("clear", "back2"),
                ("set", "dead"), ("clear", "back3")]
    v.note(f"loss of signal changes at entries {changes}, marks {marks}")
    if len(changes) != len(expected):
        v.fail(f"{len(changes)} loss-of-signal changes, expected {len(expected)}")
        return
    names = sorted(marks, key=marks.get)
    for (kind, entry), (want, segment) in zip(changes, expected):
        start = marks[segment]
        stop = marks[names[names.index(segment) + 1]] if names.index(segment) + 1 < len(names) else None
        late = start + LOS_COUNT_RESET + 6 + (6 if segment == "gap" else 0)
        if kind != want or entry < start + LOS_COUNT_RESET or entry > late:
            v.fail(f"loss of signal {kind} at entry {entry}, expected {want} from entry "
                   f"{start + LOS_COUNT_RESET} to {late} ({segment})")
    if not v.model.lock:
        v.fail("not locked at the end of the run")


def evaluate_weak(v):
    changes = v.scenario.info.get("los_changes")
    if changes is None:
        v.fail("no loss-of-signal trace")
    elif changes:
        v.fail(f"loss of signal on an input of {v.scenario.info['rms']} LSB rms: {changes}")
    gain = v.model.gain_state / 65536.0
    v.note(f"gain {gain.round(2).tolist()} at the end of the run")
    if gain.min() < WEAK_GAIN:
        v.fail(f"gain {gain.round(2).tolist()} has not risen to {WEAK_GAIN} toward the target")


# Symbols after a format switch before the bits are checked
SWITCH_SETTLE = 2_000


# Beats on each side of a format switch over which the frequency estimate is compared
SWITCH_FREQ_SPAN = 256


def evaluate_switch(v):
    s, c = v.scenario, v.capture
    first, second = s.info["first"], s.info["second"]
    switch_cycles = [v.cycle_of_entry(first), v.cycle_of_entry(second)]
    rises, falls = lock_edges(v.model, c.t0, v.model.cycle - 1)
    if not rises or rises[0] >= switch_cycles[0]:
        v.fail("not locked before the switch to 16QAM")
        return
    lost = [f for f in falls if f > rises[0]]
    if lost:
        v.fail(f"lock lost at cycles {lost} across the format switches")
    check_no_restart(v, c.t0)
    others = actions_between(v.model, rises[0], v.model.cycle, ("rebuild", "load"))
    if others:
        v.fail(f"recovery actions under lock: {[(a['kind'], a['cycle']) for a in others]}")

    # quadrant rotation and polarization stay put across both switches
    P = s.P
    spans = [(rises[0], first), (first, second), (second, s.beats)]
    seen = set()
    for start_cycle, stop_entry in spans:
        start = output_symbol_at_cycle(s, c, start_cycle) if start_cycle > c.t0 + first else \
            max(output_symbol_at_cycle(s, c, rises[0]), 0)
        stop = stop_entry * P
        part = [w for w in v.windows if w.first >= start and w.first + POL_WINDOW <= stop]
        seen |= {(w.carried, w.rotation) for w in part}
    if len(seen) != 1:
        v.fail(f"polarization or absolute quadrant changed across the switches: {sorted(seen)}")
    else:
        v.note(f"outputs (polarization, quadrant rotation) {seen.pop()} throughout")

    # The frequency estimate must not step when 16QAM starts, whose terms are
    # far smaller than the QPSK ones in F: no change from one beat to the next
    # after the switch exceeds the largest one before it. On the way back the
    # QPSK terms soon outweigh F, and the figures are only noted.
    trace = np.array(v.model.dphi_trace, dtype=np.int64)
    for entry in (first, second):
        t = v.cycle_of_entry(entry)
        before = trace[(trace[:, 0] >= t - SWITCH_FREQ_SPAN) & (trace[:, 0] < t), 1]
        after = trace[(trace[:, 0] >= t - 1) & (trace[:, 0] < t + SWITCH_FREQ_SPAN), 1]
        step_before = int(np.abs(np.diff(before)).max())
        step_after = int(np.abs(np.diff(after)).max())
        v.note(f"dphi at the switch of beat {entry}: {before.min()} to {before.max()} before, "
               f"{after.min()} to {after.max()} after, largest change per beat {step_before} "
               f"before and {step_after} after")
        if entry == first and step_after > step_before:
            v.fail(f"frequency estimate stepped by {step_after} when 16QAM started "
                   f"(at most {step_before} per beat before)")

    # bits per segment after the settling time
    rx = c.bit_stream()
    tx = tx_for_outputs(s, c, "tx_values")
    for (a, b), fmt in (((first, second), bits.QAM16), ((second, s.beats), bits.QPSK)):
        start = a * P + SWITCH_SETTLE
        stop = b * P
        found = bits.check_bits(rx[:, :stop], tx[:, :stop], fmt, start=start)
        errors = sum(x.errors for x in found)
        count = sum(x.bits for x in found)
        v.note(f"{fmt} from symbol {start} to {stop}: {errors} errors in {count} bits")
        if errors > BER_QAM * count:
            v.fail(f"{fmt} after the switch: {errors} errors in {count} bits, bound {BER_QAM:g}")


# Slip kinds of the model's actions. A REPEAT puts one transmitted symbol on
# two outputs and raises the delay by one.
SLIP_SKIP = 1
SLIP_REPEAT = 2

CENTER_TAP = 7


def band_energy(taps):
    """Energy per tap of the four filters after [1 2 1] smoothing, summed over filters."""
    taps = np.asarray(taps, dtype=np.int64)
    kernel = np.array([1, 2, 1])
    band = np.zeros(taps.shape[1])
    for f in range(taps.shape[0]):
        for part in range(2):
            smooth = np.convolve(taps[f, :, part], kernel)[1:-1]
            band += smooth.astype(float) ** 2
    return band


def carried_delays(windows, p):
    """(first symbol, tx polarization, delay) of every window that output p carries."""
    return [(w.first, w.carried[p], int(w.delay[p, w.carried[p]])) for w in windows
            if w.carried[p] >= 0]


def delay_jumps(windows, p):
    """(symbol span, step) of every delay change of output p between carried windows.

    A window that holds a slip correlates with neither delay, so a jump is
    taken between the last carried window before it and the next one after.
    """
    seen = carried_delays(windows, p)
    return [((a[0] + POL_WINDOW, b[0]), b[2] - a[2])
            for a, b in zip(seen, seen[1:]) if a[1] == b[1] and b[2] != a[2]]


def slip_symbols(scenario, capture, actions):
    """First output symbol filtered with each wrapped re-center, and its delay step.

    The slip is carried by the first valid beat that arrives at or after a - 7;
    the walk has no input gap, so that is entry a - 7 - t0.
    """
    slips = []
    for a in actions:
        if a["slip"]:
            symbol = (a["cycle"] - 7 - capture.t0) * scenario.P
            slips.append((symbol, 1 if a["slip"] == SLIP_REPEAT else -1, a["cycle"]))
    return slips


def segment_errors(v, start, slips):
    """Bit errors between slips, each segment on its own alignment.

    Every slip moves the output against the transmitted stream by one symbol,
    so one alignment for the whole run would count every bit after the first
    slip as a coin toss. The symbol that carries a slip decodes against the
    repeated or skipped neighbour, so it is left out, and nothing else is.
    """
    rx = v.capture.bit_stream()
    tx = tx_for_outputs(v.scenario, v.capture, "tx_values")
    edges = [s for s, _, _ in slips if s > start]
    bounds = [start] + [e + 1 for e in edges]
    stops = edges + [rx.shape[1]]
    errors = count = 0
    delays = []
    for first, stop in zip(bounds, stops):
        if stop - first < 2048:
            v.fail(f"segment {first} to {stop} too short to align")
            continue
        found = bits.check_bits(rx[:, :stop], tx[:, :stop], bits.QPSK, start=first)
        if not bits.distinct(found):
            v.fail(f"segment {first} to {stop} puts both outputs on one transmitted polarization")
        errors += sum(a.errors for a in found)
        count += sum(a.bits for a in found)
        delays.append([a.delay for a in found])
        for a in found:
            if a.errors:
                v.note(f"segment {first} to {stop}, output {a.rx_pol}: errors at symbols "
                       f"{a.error_symbols[:8].tolist()}")
    return errors, count, delays


def evaluate_walk(v):
    s, c = v.scenario, v.capture
    P = s.P
    lock = check_lock_within(v, LOCK_TARGET)
    check_no_restart(v, c.t0)
    recenters = actions_between(v.model, c.t0, v.model.cycle, ("recenter",))
    slips = slip_symbols(s, c, recenters)
    v.note(f"re-centers at cycles {[a['cycle'] for a in recenters]}, "
           f"slips {[(cycle, step) for _, step, cycle in slips]}")
    if not recenters:
        v.fail("re-centering never fired")
        return
    if lock is None:
        return
    falls = lock_edges(v.model, lock, v.model.cycle - 1)[1]
    if falls:
        v.fail(f"lock lost at cycles {falls} during the walk")

    # one re-center per sample of drift, the taps being T/2 spaced
    ppm = s.info["ppm"]
    drift = 2 * (v.model.cycle - lock) * P * abs(ppm) * 1e-6
    after = [a for a in recenters if a["cycle"] > lock]
    v.note(f"{len(after)} re-centers after lock for {drift:.2f} samples of drift")
    if abs(len(after) - drift) > 1:
        v.fail(f"{len(after)} re-centers for {drift:.2f} samples of drift")
    wanted = 1 if ppm > 0 else -1
    wrong = [a["cycle"] for a in recenters if (a["down"] and ppm > 0) or (not a["down"] and ppm < 0)]
    if wrong:
        v.fail(f"re-centers against the walk at cycles {wrong}")
    if any(step != wanted for _, step, _ in slips):
        v.fail(f"slips of the wrong kind for {ppm:+g} ppm")

    # main tap of the in-band response within one tap of the center
    far = []
    for d in decided_windows(v.model):
        if d["cycle"] <= lock:
            continue
        band = band_energy(d["taps"])
        main = int(np.argmax(band))
        if abs(main - CENTER_TAP) > 1:
            far.append((d["cycle"], main))
    if far:
        v.fail(f"in-band main tap more than one tap from the center at (cycle, tap) {far[:6]}")

    # the output delay moves exactly at each flagged slip, by its step
    start = output_symbol_at_cycle(s, c, lock)
    tracked = [w for w in v.windows if w.first >= start]
    flagged = [(symbol, step) for symbol, step, cycle in slips if cycle > lock]
    for p in range(2):
        jumps = delay_jumps(tracked, p)
        matched = []
        for (first, last), step in jumps:
            hits = [f for f in flagged if first - POL_WINDOW < f[0] < last + POL_WINDOW]
            if len(hits) != 1 or hits[0][1] != step:
                v.fail(f"output {p}: delay step {step:+d} between symbols {first} and {last} "
                       f"matches no single flagged slip")
            matched.extend(hits)
        missing = [f for f in flagged if f not in matched]
        if missing:
            v.fail(f"output {p}: flagged slips at symbols {missing} without a delay jump")
        v.note(f"output {p}: delay jumps {jumps}")
    rotations = {w.rotation for w in tracked if min(w.carried) >= 0}
    if len(rotations) != 1:
        v.fail(f"absolute quadrant rotation changed during the walk: {sorted(rotations)}")

    # no bit error at 20 dB but the one symbol of each slip
    first = start + BER_SETTLE
    errors, count, delays = segment_errors(v, first, slips)
    v.note(f"bits from symbol {first}: {errors} errors in {count}, delays per segment {delays}")
    if count == 0 or errors > BER_20DB * count:
        v.fail(f"{errors} bit errors in {count} bits from symbol {first}, bound {BER_20DB:g}")


def evaluate_qam(v):
    lock = check_lock_within(v, LOCK_TARGET)
    check_no_restart(v, v.capture.t0)
    P = v.scenario.P
    start = (len(v.capture.soft) * P) // 2
    check_ber(v, bits.QAM16, start, BER_QAM)
    if lock is None:
        return


# PRBS31 taps of the checker, x^31 + x^28 + 1
PRBS31_TAPS = (28, 31)


def prbs31_flags(capture, fmt):
    """Flagged bits per output beat and polarization, (beats, 2), from the
    hard bits as the PRBS checker takes them (bits 3 to 0 of each 16QAM symbol)."""
    per_symbol = bits.BITS_PER_SYMBOL[fmt]
    hard = capture.bit_stream()
    shifts = np.arange(per_symbol - 1, -1, -1)
    stream = ((hard[:, :, None] >> shifts) & 1).reshape(2, -1)
    a, b = PRBS31_TAPS
    padded = np.concatenate((np.zeros((2, b), dtype=np.int64), stream), axis=1)
    flags = padded[:, b:] ^ padded[:, b - a:-a] ^ padded[:, :-b]
    per_beat = flags.reshape(2, len(capture.bits), -1).sum(axis=2)
    return per_beat.T


def span_ber(flags, mask, bits_per_beat):
    """Bit error ratio of each polarization over the output beats of mask,
    each bit error being flagged three times."""
    count = int(mask.sum()) * bits_per_beat
    return flags[mask].sum(axis=0) / 3.0 / max(count, 1)


def locked_spans_over(v, flags, spans, wanted, locked_from, bits_per_beat):
    """(window, BER of X, BER of Y) of every span in wanted whose output beats
    have lock set from cycle locked_from on, in the model or a STATUS read,
    with a bit error ratio above BER_QAM on a polarization."""
    c = v.capture
    cycles = np.asarray(c.cycles, dtype=np.int64)
    locks = np.asarray(c.locks, dtype=np.int64)
    polls = [cycle for cycle, status in c.polls if status & STATUS_LOCK and cycle >= locked_from]
    over = []
    for k in wanted:
        inside = spans == k
        if not inside.any():
            continue
        first, last = cycles[inside][0], cycles[inside][-1]
        locked = (locks[inside & (cycles >= locked_from)] > 0).any()
        polled = any(first <= cycle <= last for cycle in polls)
        ber = span_ber(flags, inside, bits_per_beat)
        if (locked or polled) and ber.max() > BER_QAM:
            over.append((int(k), *np.round(ber, 4).tolist()))
    return over


def evaluate_polstep(v):
    """Lock before the step without wrong decisions, lock lost within two
    windows of the step and never set after them over a window of wrong
    decisions, and back within the target with correct decisions and without
    a restart. Decisions count as wrong in a span whose bit error ratio on a
    polarization, from the PRBS flags, exceeds BER_QAM."""
    s, c = v.scenario, v.capture
    P = s.P
    window = POLSTEP_WINDOW
    per_beat = bits.BITS_PER_SYMBOL[bits.QAM16] * P
    step_cycle = v.cycle_of_entry(s.info["step_beat"])
    cycles = np.asarray(c.cycles, dtype=np.int64)
    flags = prbs31_flags(c, bits.QAM16)
    spans = (cycles - LATENCY - step_cycle) // window
    rises, falls = lock_edges(v.model, c.t0, v.model.cycle - 1)
    v.note(f"plain run locks at beat {s.info['plain_lock']}, step at beat {s.info['step_beat']}, "
           f"lock rises at beats {[r - c.t0 for r in rises]}, falls at {[f - c.t0 for f in falls]}")

    # (a) lock before the step, over windows of correct decisions
    if not rises or rises[0] >= step_cycle:
        v.fail("(a) not locked before the rotation step")
        return
    if not any(d["first_beat"] == step_cycle for d in decided_windows(v.model)):
        v.fail(f"the step beat (cycle {step_cycle}) does not start a window")
    if not v.model.state_at(step_cycle)[1]:
        v.fail("(a) lock not set at the step")
    before = (cycles >= rises[0]) & (spans < 0)
    v.note(f"from lock to the step: {flags[before].sum(axis=0).tolist()} flags, bit error ratio "
           f"{np.round(span_ber(flags, before, per_beat), 5).tolist()}")
    over = locked_spans_over(v, flags, spans, np.unique(spans[spans < 0]), rises[0], per_beat)
    if over:
        v.fail(f"(a) lock set over windows of wrong decisions before the step, (window, BER X, "
               f"BER Y) {over[:6]}")

    # (b) lost within two windows of the step, and from the decision of the
    # second window on never set over a window of wrong decisions
    free_until = step_cycle + 2 * window - 1 + DECISION_EFFECT
    drops = [f for f in falls if f > step_cycle]
    flagged = np.unique(spans[(spans >= 0) & (flags.sum(axis=1) > 0)])
    v.note(f"lock lost {'-' if not drops else drops[0] - step_cycle} cycles after the step; "
           f"windows from the step with flagged bits: {flagged.tolist()[:12]}")
    if not drops or drops[0] > free_until:
        v.fail(f"(b) lock not lost within two windows of the step (falls "
               f"{[f - step_cycle for f in drops]} cycles after it)")
    over = locked_spans_over(v, flags, spans, np.unique(spans[spans >= 2]), free_until, per_beat)
    if over:
        v.fail(f"(b) lock set over windows of wrong decisions after the step, (window, BER X, "
               f"BER Y) {over[:6]}")

    # (c) back within the target, with correct decisions from then on, and no restart
    back = [r for r in rises if drops and r > drops[0]]
    if not back:
        v.fail("(c) lock not regained after the step")
    else:
        symbols = (back[0] - step_cycle) * P
        v.note(f"{s.info['step_deg']} degrees: lock back {symbols} symbols after the step")
        if symbols > RELOCK_TARGET:
            v.fail(f"(c) relock after {symbols} symbols, target {RELOCK_TARGET}")
        later = cycles >= back[0]
        ber = span_ber(flags, later, per_beat)
        v.note(f"from the relock on: {flags[later].sum(axis=0).tolist()} flags, bit error ratio "
               f"{np.round(ber, 5).tolist()}")
        if ber.max() > BER_QAM:
            v.fail(f"(c) bit error ratio {np.round(ber, 5).tolist()} from the relock on, bound {BER_QAM:g}")
        lost_again = [f for f in falls if f > back[0]]
        if lost_again:
            v.fail(f"(c) lock lost again at cycles {lost_again}")
    if not v.model.lock:
        v.fail("(c) not locked at the end of the run")
    check_no_restart(v, c.t0)
    restarts = [c.counters[k] for k in (RST_DIV, RST_TMO, RST_SW)]
    if any(restarts):
        v.fail(f"(c) restart counters {restarts}")
    if c.irq_raw is None:
        v.fail("(c) IRQ_RAW not read")
    elif c.irq_raw & RESTART_EVENTS:
        v.fail(f"(c) restart events in IRQ_RAW 0x{c.irq_raw:03x}")


def evaluate_polwalk(v):
    """The checks of the rotation step, and a relock that re-centers in
    ACQUIRE between good windows. The re-center must count its window, and
    lock must return on the decision of the LOCK_COUNT-th good window counted
    through it, at the cycle that the window timing gives. Every scheduled
    STATUS read must show the state and LOCK that the decision rules give,
    and CNT_RECENTER must count every re-center between its two reads."""
    evaluate_polstep(v)
    s, c = v.scenario, v.capture
    walk = s.info["walk"]
    lock_count = s.info["lock_count"]
    step_cycle = v.cycle_of_entry(s.info["step_beat"])

    # the relock of this run, by the decision rules
    replay = relock_by_rule(decided_windows(v.model), step_cycle, lock_count)
    v.note(f"decisions from the step (entry, state, good count met, good, action): "
           f"{replay_text(replay, c.t0)}")
    seen = walk_of_relock(replay, lock_count)
    if seen is None:
        v.fail("no re-center in ACQUIRE between good windows of the relock")
        return
    marks = [e["cycle"] - c.t0 for e in seen["counted"] if e["action"] == "recenter"]
    relock = seen["lock"] - c.t0
    v.note(f"re-centers at entries {marks}, the first at a good count of {seen['met']}, relock at "
           f"entry {relock}, {(seen['lock'] - step_cycle) * s.P} symbols after the step")
    if (marks, relock) != (walk["recenters"], walk["relock"]):
        v.fail(f"re-centers at entries {marks} and relock at {relock}, the scenario's model run "
               f"gave {walk['recenters']} and {walk['relock']}")
    made = {a["cycle"] - c.t0 for a in v.model.actions if a["kind"] == "recenter"}
    if not set(marks) <= made:
        v.fail(f"the model made no re-center at entries {sorted(set(marks) - made)}")

    # lock on the decision of the counted windows, and the model with it
    timed = relock_cycle_by_timing(seen["counted"])
    if timed != seen["lock"]:
        v.fail(f"relock decision in cycle {seen['lock']}, the window timing gives {timed}")

    # relock bound, with the settling time ending where the first counted window starts
    window = 1 << seen["counted"][0]["win_log2"]
    settle = seen["counted"][0]["first"] - step_cycle
    bound = settle + (lock_count + 2) * window + RECENTER_ABORT * len(marks) + DECISION_EFFECT - 1
    v.note(f"relock {(seen['lock'] - step_cycle) * s.P} symbols after the step, bound "
           f"{bound * s.P} with {settle * s.P} symbols of settling")
    if seen["lock"] - step_cycle > bound:
        v.fail(f"relock {(seen['lock'] - step_cycle) * s.P} symbols after the step, bound {bound * s.P}")
    rises = [r for r in lock_edges(v.model, step_cycle, v.model.cycle - 1)[0] if r > step_cycle]
    if not rises or rises[0] != seen["lock"]:
        v.fail(f"model lock rises in cycles {rises[:2]}, the decision rules give {seen['lock']}")

    # the design's registers around the re-centers and the relock
    values = {(cycle - c.t0, addr): data for cycle, addr, data in c.reads}
    listed = sorted((entry, f"0x{addr:03x}", data) for (entry, addr), data in values.items())
    v.note(f"reads (entry, address, value): {listed}")
    for entry in sorted(e for e, addrs in s.reads.items() if REG["STATUS"] in addrs):
        state, lock = status_by_rule(replay, c.t0 + entry)
        status = values.get((entry, REG["STATUS"]))
        if status is None:
            v.fail(f"STATUS of entry {entry} not read")
        elif status_state(status) != state or bool(status & STATUS_LOCK) != lock:
            v.fail(f"STATUS 0x{status:02x} at entry {entry}, expected state {state} and LOCK "
                   f"{int(lock)} (re-centers at {marks}, relock at {relock})")
    counted = sorted(e for e, addrs in s.reads.items() if REG["CNT_RECENTER"] in addrs)
    counts = [values.get((entry, REG["CNT_RECENTER"])) for entry in counted]
    if len(counts) != 2 or None in counts:
        v.fail(f"CNT_RECENTER not read on both sides of the re-centers ({counts})")
    elif counts[1] - counts[0] != len(marks):
        v.fail(f"CNT_RECENTER {counts[0]} before the re-centers and {counts[1]} after "
               f"{len(marks)} of them")
    if c.irq_raw is not None and not c.irq_raw & (1 << RECENTER):
        v.fail(f"re-center event not set in IRQ_RAW 0x{c.irq_raw:03x}")


def evaluate_phase(v):
    fmt = v.scenario.info["fmt"]
    found = bit_errors(v.scenario, v.capture, fmt, PHASE_SETTLE[fmt])
    errors = sum(a.errors for a in found)
    count = sum(a.bits for a in found)
    v.note(f"phase {v.scenario.info['phase']} rad: {errors} errors in {count} bits")
    if errors:
        v.fail(f"{errors} bit errors with a fixed phase of {v.scenario.info['phase']} rad and no noise")
    if not bits.distinct(found):
        v.fail("both outputs on one polarization")


def evaluate_lowered(v):
    """The window open when WIN_LOG2 drops keeps 2^7 beats and is decided
    mixed, as is every later window of 2^6 beats, and lock is never set."""
    s, c = v.scenario, v.capture
    model = v.model
    decided = decided_windows(model)
    shape = [(d["first_beat"] - c.t0, d["last_beat"] - c.t0, d["win_log2"]) for d in decided]
    v.note(f"windows (first, last, W): {shape}")
    expected = [(0, 127, 7)] + [(128 + 64 * k, 191 + 64 * k, 6) for k in range(LOWERED_WINDOWS - 1)]
    if shape[:len(expected)] != expected:
        v.fail(f"windows {shape}, expected {expected}")
    for d in decided:
        cond = d["conditions"]
        disp = max(sup.dispersion_count(d["QX"], d["PX"], d["win_log2"], model.G),
                   sup.dispersion_count(d["QY"], d["PY"], d["win_log2"], model.G))
        v.note(f"window from beat {d['first_beat'] - c.t0}: dispersion count {disp}, "
               f"mixed {cond['mixed']}, good {cond['good']}")
        if cond["good"] or not cond["mixed"]:
            v.fail(f"window from beat {d['first_beat'] - c.t0} decided good or not mixed "
                   f"(dispersion count {disp})")
    rises, _ = lock_edges(model, c.t0, model.cycle - 1)
    if rises:
        v.fail(f"lock set at cycles {rises}")
    polled = [cycle for cycle, status in c.polls if status & STATUS_LOCK]
    if polled:
        v.fail(f"STATUS read with LOCK set in cycles {polled[:4]}")
    if not c.polls:
        v.note("no STATUS reads (model-only run)")


EVALUATORS = {
    "lock": evaluate_lock, "singular": evaluate_singular, "step": evaluate_step,
    "coupling45": evaluate_plain, "dgd05": evaluate_plain, "dropout": evaluate_dropout,
    "dead": evaluate_dead, "switch": evaluate_switch, "walk": evaluate_walk,
    "qam": evaluate_qam, "phase": evaluate_phase, "limits": evaluate_limits,
    "los": evaluate_los, "weak": evaluate_weak, "polstep": evaluate_polstep,
    "polwalk": evaluate_polwalk,
    "lowered": evaluate_lowered,
}


def evaluate(scenario, capture):
    v = Verdict(scenario, capture)
    check_common(v)
    EVALUATORS[scenario.name.split("_")[0]](v)
    return v
