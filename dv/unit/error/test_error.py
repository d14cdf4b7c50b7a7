# =============================================================================
# test_error.py : error unit tests against an independent model
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

Y_W = 10
E_W = 12
E_SHIFT = 10
R2_W = 20
POS_W = 6
GRAD_MAX = 8
ERR_LAT = 4
POW_LAT = 6

SUP_ACQUIRE, SUP_TRACK, SUP_REBUILD, SUP_RECENTER, SUP_RESTART = range(5)
FMT_QPSK, FMT_16QAM = 0, 1

DEFAULT_RADII = dict(r2_qpsk=8192, r2_16qam=10813, rde_r1=1638, rde_r2=8192,
                     rde_r3=14746, rde_th12=4915, rde_th23=11469)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def rnd(x, n):
    return x if n == 0 else (x + (1 << (n - 1))) >> n


def scale(y, diff):
    return (sat(rnd(y[0] * diff, E_SHIFT), E_W), sat(rnd(y[1] * diff, E_SHIFT), E_W))


def directed(beat):
    """RDE radius in TRACK, and in ACQUIRE with a good count of 1 or more."""
    state = beat["sup_state"]
    return state == SUP_TRACK or (state == SUP_ACQUIRE and beat["sup_good"] == 1)


def beat_errors(beat, build):
    """Errors of one beat as placed on e_o, and the beat's error power."""
    p, g, en16 = build
    is16 = en16 and beat["fmt"] == FMT_16QAM
    radii = beat["radii"]
    errors = [[None] * g for _ in range(2)]
    power = 0
    for j in range(g):
        pos = min(beat["grad_pos"][j], p - 1)
        for pol in range(2):
            y = beat["y"][pol][pos]
            m = y[0] * y[0] + y[1] * y[1]
            r_cma = radii["r2_16qam"] if is16 else radii["r2_qpsk"]
            e_cma = scale(y, r_cma - m)
            if is16:
                if m < radii["rde_th12"]:
                    r_rde = radii["rde_r1"]
                elif m < radii["rde_th23"]:
                    r_rde = radii["rde_r2"]
                else:
                    r_rde = radii["rde_r3"]
                e_rde = scale(y, r_rde - m)
            else:
                e_rde = e_cma
            errors[pol][j] = e_rde if (is16 and directed(beat)) else e_cma
            e_pow = e_rde if is16 else e_cma
            power += e_pow[0] ** 2 + e_pow[1] ** 2
    return errors, power


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------

def to_field(value, width):
    return value & ((1 << width) - 1)


def from_field(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_complex(values, width):
    """Element 0 at the least significant end, re above im in each element."""
    word = 0
    for i, (re, im) in enumerate(values):
        word |= ((to_field(re, width) << width) | to_field(im, width)) << (2 * width * i)
    return word


def unpack_complex(word, count, width):
    out = []
    for i in range(count):
        element = word >> (2 * width * i)
        out.append((from_field(element >> width, width), from_field(element, width)))
    return out


def uint(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack_positions(positions):
    word = 0
    for j, pos in enumerate(positions):
        word |= to_field(pos, POS_W) << (POS_W * j)
    return word


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

class Stimulus:
    def __init__(self, rng, build, mode, rest_width):
        self.rng = rng
        self.rest_width = rest_width
        self.build = build
        self.mode = mode
        self.radii = dict(DEFAULT_RADII)
        self.fmt = mode.get("fmt", FMT_QPSK)
        self.sup_state = mode.get("start_state", SUP_ACQUIRE)
        self.sup_good = mode.get("start_good", 0)

    def symbol(self, style):
        rng = self.rng
        if style == "full":
            return (rng.randint(-512, 511), rng.randint(-512, 511))
        if style == "edge":
            return (rng.choice([-512, 511, -511, 0]), rng.choice([-512, 511, -511, 0]))
        if style == "qpsk":
            return (rng.choice([-64, 64]) + rng.randint(-20, 20),
                    rng.choice([-64, 64]) + rng.randint(-20, 20))
        level = [-86, -29, 29, 86]
        return (rng.choice(level) + rng.randint(-12, 12), rng.choice(level) + rng.randint(-12, 12))

    def radius_set(self):
        rng = self.rng
        if rng.random() < 0.5:
            return dict(DEFAULT_RADII)
        radii = {k: rng.randint(0, (1 << R2_W) - 1) for k in DEFAULT_RADII}
        if rng.random() < 0.5:
            low, high = sorted(rng.randint(0, 20000) for _ in range(2))
            radii["rde_th12"], radii["rde_th23"] = low, high
        return radii

    def magnitude_at(self, y, positions):
        """|y|^2 of one selected symbol, to put a threshold exactly on it."""
        p, g, _ = self.build
        j = self.rng.randrange(g)
        re, im = y[self.rng.randrange(2)][min(positions[j], p - 1)]
        return re * re + im * im

    def beat(self):
        rng = self.rng
        p, g, _ = self.build
        mode = self.mode
        if mode["cfg_change"] > rng.random():
            self.radii = self.radius_set()
        if mode["state_change"] > rng.random():
            self.sup_state = rng.randrange(5)
        if mode["state_change"] > rng.random():
            self.sup_good = rng.randrange(2)
        if mode["fmt_change"] > rng.random():
            self.fmt = rng.randrange(2)
        style = rng.choice(mode["styles"])
        positions = [rng.randrange(p) if rng.random() < 0.8 else rng.randrange(1 << POS_W)
                     for _ in range(GRAD_MAX)]
        y = [[self.symbol(style) for _ in range(p)] for _ in range(2)]
        if mode.get("boundary"):
            self.radii["rde_th12"] = self.magnitude_at(y, positions)
            self.radii["rde_th23"] = self.magnitude_at(y, positions)
        return dict(
            valid=int(rng.random() < mode["valid_rate"]),
            first=rng.randrange(2),
            fmt=self.fmt,
            phase=rng.randrange(2),
            slip=rng.randrange(3),
            grad_pos=positions,
            y=y,
            radii=dict(self.radii),
            sup_state=self.sup_state,
            sup_good=self.sup_good,
            rest=rng.getrandbits(self.rest_width),
        )


def idle_beat(build):
    p, _, _ = build
    return dict(valid=0, first=0, fmt=0, phase=0, slip=0, grad_pos=[0] * GRAD_MAX,
                y=[[(0, 0)] * p for _ in range(2)], radii=dict(DEFAULT_RADII),
                sup_state=0, sup_good=0, rest=0)


def drive(dut, beat):
    dut.y_i.value = pack_complex(beat["y"][0] + beat["y"][1], Y_W)
    dut.tag_valid_i.value = beat["valid"]
    dut.tag_first_i.value = beat["first"]
    dut.tag_fmt_i.value = beat["fmt"]
    dut.tag_phase_i.value = beat["phase"]
    dut.tag_slip_i.value = beat["slip"]
    dut.tag_grad_pos_i.value = pack_positions(beat["grad_pos"])
    dut.rcfg_rest_i.value = beat["rest"]
    for name, value in beat["radii"].items():
        getattr(dut, name + "_i").value = value
    dut.sup_state_i.value = beat["sup_state"]
    dut.sup_good_i.value = beat["sup_good"]


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------

async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    p = uint(dut.build_p_o)
    g = uint(dut.build_g_o)
    en16 = bool(uint(dut.build_16qam_o))
    build = (p, g, en16)
    dut.rst_n.value = 0
    drive(dut, idle_beat(build))
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("build P=%d G=%d EN_16QAM=%d", p, g, en16)
    return build


def check_cycle(dut, build, history, cycle, counts):
    """Compare the outputs of this cycle with the beats that entered earlier."""
    _, g, _ = build
    beat = history.get(cycle - ERR_LAT)
    tag_valid = uint(dut.tag_valid_o)
    if beat is None:
        assert tag_valid == 0, f"cycle {cycle}: tag valid without a beat"
    else:
        got_tag = (tag_valid, uint(dut.tag_first_o),
                   uint(dut.tag_fmt_o), uint(dut.tag_phase_o),
                   uint(dut.tag_slip_o), uint(dut.tag_grad_pos_o))
        exp_tag = (beat["valid"], beat["first"], beat["fmt"], beat["phase"], beat["slip"],
                   pack_positions(beat["grad_pos"]))
        assert got_tag == exp_tag, f"cycle {cycle}: tag {got_tag} expected {exp_tag}"
        if beat["valid"]:
            errors, _ = beat_errors(beat, build)
            got = unpack_complex(uint(dut.e_o), 2 * g, E_W)
            exp = errors[0] + errors[1]
            assert got == exp, f"cycle {cycle}: e_o {got} expected {exp}"
            counts["errors"] += 1
    beat = history.get(cycle - POW_LAT)
    if beat is not None and beat["valid"]:
        _, power = beat_errors(beat, build)
        got = uint(dut.err_pow_o)
        assert got == power, f"cycle {cycle}: err_pow_o {got} expected {power}"
        counts["power"] += 1


async def run(dut, seed, cycles, mode, reset_at=None):
    rng = random.Random(seed)
    build = await start(dut)
    stim = Stimulus(rng, build, mode, len(dut.rcfg_rest_i))
    history = {}
    counts = {"errors": 0, "power": 0}
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        check_cycle(dut, build, history, cycle, counts)
        if reset_at is not None and reset_at <= cycle < reset_at + 3:
            dut.rst_n.value = 0
            history.clear()
            beat = idle_beat(build)
        else:
            dut.rst_n.value = 1
            beat = stim.beat()
            history[cycle] = beat
        drive(dut, beat)
    assert counts["errors"] > cycles // 4 and counts["power"] > cycles // 4, counts
    dut._log.info("checked %d error beats and %d power beats", counts["errors"], counts["power"])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

MIXED = dict(valid_rate=0.85, cfg_change=0.3, state_change=0.3, fmt_change=0.2,
             styles=["full", "edge", "qpsk", "qam"])


@cocotb.test()
async def random_traffic(dut):
    """Random symbols, positions, formats, states and radii changing every cycle"""
    mode = dict(MIXED, cfg_change=1.0, state_change=1.0, fmt_change=0.5)
    await run(dut, 101, 400, mode)


@cocotb.test()
async def qpsk_acquire(dut):
    """QPSK constellation with default radii"""
    mode = dict(MIXED, cfg_change=0.0, state_change=0.0, fmt_change=0.0, styles=["qpsk"],
                fmt=FMT_QPSK)
    await run(dut, 102, 200, mode)


@cocotb.test()
async def qam_track_and_acquire(dut):
    """16QAM constellation across ACQUIRE and TRACK, default radii"""
    mode = dict(MIXED, cfg_change=0.0, state_change=0.1, fmt_change=0.0, styles=["qam"],
                fmt=FMT_16QAM)
    await run(dut, 103, 300, mode)


@cocotb.test()
async def rde_thresholds(dut):
    """RDE thresholds placed exactly on selected symbol magnitudes"""
    mode = dict(MIXED, cfg_change=0.0, state_change=0.0, fmt_change=0.0, styles=["qam"],
                fmt=FMT_16QAM, boundary=True, start_state=SUP_TRACK)
    await run(dut, 107, 200, mode)


@cocotb.test()
async def saturation(dut):
    """Edge symbols and extreme radii saturate e"""
    mode = dict(MIXED, cfg_change=0.5, styles=["edge", "full"])
    await run(dut, 104, 200, mode)


@cocotb.test()
async def gaps(dut):
    """Sparse valid beats"""
    mode = dict(MIXED, valid_rate=0.3)
    await run(dut, 105, 300, mode)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic drops the beats in flight and restarts clean"""
    await run(dut, 106, 300, MIXED, reset_at=150)


@cocotb.test()
async def qam_good_count(dut):
    """16QAM in ACQUIRE takes R2_16QAM at good count 0, the RDE radius at 1,
    and R2_16QAM in an action cycle whatever the count"""
    build = await start(dut)
    p, g, en16 = build
    # |y|^2 = 14792 is off both R2_16QAM and RDE_R3, so the two errors differ
    y = [[(86, 86)] * p for _ in range(2)]
    cases = [(SUP_ACQUIRE, 0, "cma"), (SUP_ACQUIRE, 1, "rde"), (SUP_RESTART, 1, "cma"),
             (SUP_REBUILD, 1, "cma"), (SUP_RECENTER, 1, "cma"), (SUP_TRACK, 0, "rde"),
             (SUP_ACQUIRE, 1, "rde"), (SUP_ACQUIRE, 0, "cma")]
    # a build without 16QAM treats the beat as QPSK
    cma_radius = DEFAULT_RADII["r2_16qam"] if en16 else DEFAULT_RADII["r2_qpsk"]
    cma = scale((86, 86), cma_radius - 14792)
    rde = scale((86, 86), DEFAULT_RADII["rde_r3"] - 14792)
    assert cma != rde
    history = {}
    counts = {"errors": 0, "power": 0}
    cycles = len(cases) + POW_LAT + 1
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        check_cycle(dut, build, history, cycle, counts)
        sent = history.get(cycle - ERR_LAT)
        if sent is not None:
            kind = sent["kind"] if en16 else "cma"
            got = unpack_complex(uint(dut.e_o), 2 * g, E_W)
            assert got == [rde if kind == "rde" else cma] * (2 * g), \
                f"cycle {cycle}: state {sent['sup_state']} good {sent['sup_good']} e_o {got[:1]}"
        if cycle < len(cases):
            state, good, kind = cases[cycle]
            beat = dict(valid=1, first=0, fmt=FMT_16QAM, phase=0, slip=0,
                        grad_pos=list(range(GRAD_MAX)), y=y, radii=dict(DEFAULT_RADII),
                        sup_state=state, sup_good=good, rest=0, kind=kind)
            history[cycle] = beat
        else:
            beat = idle_beat(build)
        drive(dut, beat)
    assert counts["errors"] == len(cases), counts
