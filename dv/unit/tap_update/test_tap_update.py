# =============================================================================
# test_tap_update.py : tap update tests against an independent model
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

BFI_W = 8
E_W = 12
TAP_W = 10
ACC_W = 20
ACC_FRAC_W = 10
POS_W = 6
GRAD_MAX = 8
HIST = 14
NUM_TAPS = 15
FILTERS = 4
CENTER_TAP = 7
TAP_ONE = 256
SUP_TRACK = 1
REV_W = 5
REV_POINTS = range(12, 17)
SLIP_NONE, SLIP_SKIP, SLIP_REPEAT = 0, 1, 2
ACC_MAX = (1 << (ACC_W - 1)) - 1

# Cycle offsets from the window of a beat (t + 9) to its error (t + 18), to the
# cycle its taps were applied in the butterfly (t + 8) and to its write (t + 23).
# FREEZE, the steps and the leak of a write are those of the cycle before it.
ERROR_AFTER_WINDOW = 9
FILTERED_AFTER_WINDOW = -1
WRITE_AFTER_WINDOW = 14
CONFIG_BEFORE_WRITE = 1


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def rnd(x, n):
    return x if n == 0 else (x + (1 << (n - 1))) >> n


def spike():
    acc_re = [[0] * NUM_TAPS for _ in range(FILTERS)]
    acc_im = [[0] * NUM_TAPS for _ in range(FILTERS)]
    acc_re[0][CENTER_TAP] = TAP_ONE << ACC_FRAC_W
    acc_re[3][CENTER_TAP] = TAP_ONE << ACC_FRAC_W
    return acc_re, acc_im, 0


def tap_view(state):
    acc_re, acc_im, phase = state
    taps = [[(acc_re[f][k] >> ACC_FRAC_W, acc_im[f][k] >> ACC_FRAC_W) for k in range(NUM_TAPS)]
            for f in range(FILTERS)]
    return taps, phase


def gradient(beat, p, g):
    """g_ab[k] = sum_j e_a[j] conj(c_b[2 pos_j + d - k]) for filters wxx, wxy, wyx, wyy."""
    win = beat["window"]
    d = beat["phase"]
    out = []
    for f in range(FILTERS):
        a, b = f >> 1, f & 1
        row = []
        for k in range(NUM_TAPS):
            g_re = g_im = 0
            for j in range(g):
                pos = min(beat["grad_pos"][j], p - 1)
                index = 2 * pos + d - k + HIST
                c_re, c_im = win[2 * b][index], win[2 * b + 1][index]
                e_re, e_im = beat["e"][a][j]
                g_re += e_re * c_re + e_im * c_im
                g_im += e_im * c_re - e_re * c_im
            row.append((g_re, g_im))
        out.append(row)
    return out


def apply_gradient(state, grad, cfg, sup_state):
    acc_re, acc_im, phase = state
    step = cfg["step_trk"] if sup_state == SUP_TRACK else cfg["step_acq"]

    def update(acc, value):
        leak = (acc >> cfg["leak_shift"]) if cfg["leak_en"] else 0
        return sat(acc - leak + rnd(value, step), ACC_W)

    new_re = [[update(acc_re[f][k], grad[f][k][0]) for k in range(NUM_TAPS)]
              for f in range(FILTERS)]
    new_im = [[update(acc_im[f][k], grad[f][k][1]) for k in range(NUM_TAPS)]
              for f in range(FILTERS)]
    return new_re, new_im, phase


def loaded(load_set):
    taps, phase = load_set
    acc_re = [[taps[f][k][0] << ACC_FRAC_W for k in range(NUM_TAPS)] for f in range(FILTERS)]
    acc_im = [[taps[f][k][1] << ACC_FRAC_W for k in range(NUM_TAPS)] for f in range(FILTERS)]
    return acc_re, acc_im, phase


def negate(value):
    """Negation clipped to the accumulator range."""
    return min(-value, ACC_MAX)


def rebuilt(state, r):
    """wyy[k] = conj(wxx[r - k]), wyx[k] = -conj(wxy[r - k]), outside taps as 0."""
    acc_re, acc_im, phase = state
    new_re = [row[:] for row in acc_re]
    new_im = [row[:] for row in acc_im]
    for k in range(NUM_TAPS):
        src = r - k
        inside = 0 <= src < NUM_TAPS
        new_re[3][k] = acc_re[0][src] if inside else 0
        new_im[3][k] = negate(acc_im[0][src]) if inside else 0
        new_re[2][k] = negate(acc_re[1][src]) if inside else 0
        new_im[2][k] = acc_im[1][src] if inside else 0
    return new_re, new_im, phase


def recentered(state, up):
    """Shift every filter by one tap and step d, with the slip of a wrap."""
    acc_re, acc_im, phase = state
    if up:
        new_re = [[0] + row[:-1] for row in acc_re]
        new_im = [[0] + row[:-1] for row in acc_im]
        new_phase = phase + 1
    else:
        new_re = [row[1:] + [0] for row in acc_re]
        new_im = [row[1:] + [0] for row in acc_im]
        new_phase = phase - 1
    slip = SLIP_NONE
    if new_phase > 1:
        new_phase, slip = 0, SLIP_REPEAT
    elif new_phase < 0:
        new_phase, slip = 1, SLIP_SKIP
    return (new_re, new_im, new_phase), slip


def winning_action(cfg):
    """Restart, then software load, then rebuild, then re-center."""
    for name in ("restart", "load", "rebuild", "recenter"):
        if cfg[name]:
            return name
    return None


class Model:
    """Tap set as seen on bank_o and dist_o, advanced once per clock edge."""

    def __init__(self, p, g):
        self.p = p
        self.g = g
        self.state = spike()
        self.dist = tap_view(self.state)
        self.slip_bank = SLIP_NONE
        self.dist_slip = SLIP_NONE
        self.windows = {}
        self.cfg = {}
        self.actions = set()
        self.resets = set()
        self.landed = 0
        self.discarded = 0
        self.held = 0
        self.after_hold = False
        self.counts = {}

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def reset_between(self, first, last):
        return any(first <= c <= last for c in self.resets)

    def act(self, cycle, cfg):
        name = winning_action(cfg)
        requests = sum(cfg[n] for n in ("restart", "load", "rebuild", "recenter"))
        if requests > 1:
            self.count("meet")
        if cycle - 1 in self.actions:
            self.count("back_to_back")
        self.actions.add(cycle)
        self.count(name)
        if name == "restart":
            self.state = spike()
        elif name == "load":
            self.state = loaded(cfg["load_set"])
        elif name == "rebuild":
            acc_re, acc_im, _ = self.state
            if any(v == -(1 << (ACC_W - 1)) for v in acc_im[0] + acc_re[1]):
                self.count("negate_edge")
            self.count(f"rebuild_r{cfg['rebuild_r']}")
            self.state = rebuilt(self.state, cfg["rebuild_r"])
        else:
            direction = "up" if cfg["recenter_up"] else "down"
            self.state, slip = recentered(self.state, cfg["recenter_up"])
            self.count(f"recenter_{direction}_{'wrap' if slip != SLIP_NONE else 'plain'}")
            self.slip_bank = slip

    def edge(self, cycle):
        """Apply the clock edge that ends this cycle."""
        self.dist = tap_view(self.state)
        self.dist_slip = self.slip_bank
        self.slip_bank = SLIP_NONE
        if cycle in self.resets:
            self.state = spike()
            self.dist = tap_view(self.state)
            self.dist_slip = SLIP_NONE
            return
        if winning_action(self.cfg[cycle]) is not None:
            self.act(cycle, self.cfg[cycle])
            return
        window_cycle = cycle - WRITE_AFTER_WINDOW
        beat = self.windows.get(window_cycle)
        if beat is None or not beat["valid"]:
            return
        if self.reset_between(window_cycle, cycle):
            return
        if beat["hold"]:
            self.held += 1
            self.after_hold = True
            return
        # A beat filtered before an action ended is stale: the action's taps
        # reach the butterfly from the cycle after the action.
        filtered = window_cycle + FILTERED_AFTER_WINDOW
        if any(filtered <= a <= cycle and not self.reset_between(a + 1, cycle)
               for a in self.actions):
            self.discarded += 1
            return
        cfg = self.cfg[cycle - CONFIG_BEFORE_WRITE]
        if cfg["freeze"]:
            return
        self.state = apply_gradient(self.state, gradient(beat, self.p, self.g), cfg,
                                    self.cfg[cycle]["sup_state"])
        self.landed += 1
        if self.after_hold:
            self.count("resume")
            self.after_hold = False


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------

def field(value, width):
    return value & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def uint(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack_window(window):
    flat = bytes(field(sample, BFI_W) for lane in window for sample in lane)
    return int.from_bytes(flat, "little")


def pack_errors(errors):
    word = 0
    for i, (re, im) in enumerate(errors[0] + errors[1]):
        word |= ((field(re, E_W) << E_W) | field(im, E_W)) << (2 * E_W * i)
    return word


def pack_positions(positions):
    word = 0
    for j, pos in enumerate(positions):
        word |= field(pos, POS_W) << (POS_W * j)
    return word


def pack_tap_set(taps, phase):
    word = phase & 1
    for f in range(FILTERS):
        for k in range(NUM_TAPS):
            re, im = taps[f][k]
            element = (field(re, TAP_W) << TAP_W) | field(im, TAP_W)
            word |= element << (1 + 2 * TAP_W * (f * NUM_TAPS + k))
    return word


def unpack_dist(word):
    taps, phase = unpack_tap_set(word >> 2)
    return taps, phase, word & 3


def unpack_tap_set(word):
    taps = []
    for f in range(FILTERS):
        row = []
        for k in range(NUM_TAPS):
            element = word >> (1 + 2 * TAP_W * (f * NUM_TAPS + k))
            row.append((signed(element >> TAP_W, TAP_W), signed(element, TAP_W)))
        taps.append(row)
    return taps, word & 1


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

BASE = dict(
    valid_rate=0.85, gap_run=0.0, sample_styles=["full", "small"], error_styles=["full", "small"],
    steps=list(range(6, 17)), cfg_change=0.2, state_change=0.2,
    leak_rate=0.0, leak_shifts=list(range(0, 32)), freeze_rate=0.0,
    load_rate=0.0, restart_rate=0.0, both_rate=0.0, rebuild_rate=0.0, recenter_rate=0.0,
    meet_rate=0.0, load_styles=["random"], hold_run=0.0, hold_rate=0.0,
)


class Stimulus:
    def __init__(self, rng, p, g, mode, rest_width):
        self.rng = rng
        self.rest_width = rest_width
        self.p = p
        self.g = g
        self.mode = mode
        self.cfg = dict(freeze=0, leak_en=0, leak_shift=16, step_acq=8, step_trk=11, sup_state=0)
        self.in_gap = False
        self.in_hold = False
        self.last_load = -10

    def sample(self, style):
        return self.rng.randint(-128, 127) if style == "full" else self.rng.randint(-12, 12)

    def error(self, style):
        if style == "full":
            return (self.rng.randint(-2048, 2047), self.rng.randint(-2048, 2047))
        if style == "edge":
            return (self.rng.choice([-2048, 2047]), self.rng.choice([-2048, 2047]))
        return (self.rng.randint(-40, 40), self.rng.randint(-40, 40))

    def beat(self):
        rng, p, g, mode = self.rng, self.p, self.g, self.mode
        if mode["gap_run"] > 0 and rng.random() < mode["gap_run"]:
            self.in_gap = not self.in_gap
        valid = 0 if self.in_gap else int(rng.random() < mode["valid_rate"])
        if mode["hold_run"] > 0 and rng.random() < mode["hold_run"]:
            self.in_hold = not self.in_hold
        hold = valid and (self.in_hold or (mode["hold_rate"] > 0 and rng.random() < mode["hold_rate"]))
        sample_style = rng.choice(mode["sample_styles"])
        error_style = rng.choice(mode["error_styles"])
        window = [[self.sample(sample_style) for _ in range(2 * p + HIST)] for _ in range(4)]
        return dict(
            valid=valid,
            hold=int(hold),
            phase=rng.randrange(2),
            grad_pos=[rng.randrange(p) if rng.random() < 0.8 else rng.randrange(1 << POS_W)
                      for _ in range(GRAD_MAX)],
            window=window,
            e=[[self.error(error_style) for _ in range(g)] for _ in range(2)],
            rest=rng.getrandbits(4),
        )

    def config(self, cycle):
        rng, mode = self.rng, self.mode
        cfg = self.cfg
        if rng.random() < mode["cfg_change"]:
            cfg["step_acq"] = rng.choice(mode["steps"])
            cfg["step_trk"] = rng.choice(mode["steps"])
            cfg["leak_en"] = int(rng.random() < mode["leak_rate"])
            cfg["leak_shift"] = rng.choice(mode["leak_shifts"])
            cfg["freeze"] = int(rng.random() < mode["freeze_rate"])
        if rng.random() < mode["state_change"]:
            cfg["sup_state"] = rng.randrange(5)
        out = dict(cfg, restart=0, load=0, load_set=None, rebuild=0, rebuild_r=rng.randrange(12, 17),
                   recenter=0, recenter_up=rng.randrange(2), rest=rng.getrandbits(self.rest_width))
        out["restart"] = int(rng.random() < mode["restart_rate"])
        out["rebuild"] = int(rng.random() < mode["rebuild_rate"])
        out["recenter"] = int(rng.random() < mode["recenter_rate"])
        # The register file never loads in two cycles running
        if cycle - self.last_load > 1:
            out["load"] = int(rng.random() < mode["load_rate"])
            if rng.random() < mode["both_rate"]:
                out["restart"] = out["load"] = 1
        if rng.random() < mode["meet_rate"]:
            names = ["restart", "rebuild", "recenter"] + (["load"] if cycle - self.last_load > 1 else [])
            for name in rng.sample(names, rng.randint(2, len(names))):
                out[name] = 1
        if out["load"]:
            self.last_load = cycle
            out["load_set"] = (self.load_taps(rng.choice(mode["load_styles"])), rng.randrange(2))
        else:
            out["load_set"] = ([[(0, 0)] * NUM_TAPS for _ in range(FILTERS)], 0)
        return out

    def load_taps(self, style):
        """Random taps, or X filters with a spike off the center and edge values."""
        rng = self.rng
        taps = [[(rng.randint(-512, 511), rng.randint(-512, 511)) for _ in range(NUM_TAPS)]
                for _ in range(FILTERS)]
        if style == "off_center":
            for f in range(FILTERS):
                taps[f] = [(rng.randint(-6, 6), rng.randint(-6, 6)) for _ in range(NUM_TAPS)]
            spike_at = rng.choice([4, 5, 6, 8, 9, 10])
            taps[0][spike_at] = (rng.choice([-512, 400, 255]), rng.choice([-512, 100, -3]))
            taps[1][spike_at + rng.choice([-1, 0, 1])] = (rng.choice([-512, -200, 90]),
                                                          rng.choice([-512, 60, 7]))
        elif style == "edge":
            taps = [[(rng.choice([-512, 511, -1, 0]), rng.choice([-512, 511, -1, 0]))
                     for _ in range(NUM_TAPS)] for _ in range(FILTERS)]
        return taps


def idle_config():
    empty = ([[(0, 0)] * NUM_TAPS for _ in range(FILTERS)], 0)
    return dict(freeze=0, leak_en=0, leak_shift=0, step_acq=8, step_trk=11, sup_state=0,
                restart=0, load=0, load_set=empty, rebuild=0, rebuild_r=14, recenter=0,
                recenter_up=0, rest=0)


def idle_beat(p, g):
    return dict(valid=0, hold=0, phase=0, grad_pos=[0] * GRAD_MAX,
                window=[[0] * (2 * p + HIST) for _ in range(4)],
                e=[[(0, 0)] * g for _ in range(2)], rest=0)


def drive_window(dut, beat):
    dut.window_i.value = pack_window(beat["window"])
    dut.wtag_valid_i.value = beat["valid"]
    dut.wtag_hold_i.value = beat["hold"]
    dut.wtag_phase_i.value = beat["phase"]
    dut.wtag_grad_pos_i.value = pack_positions(beat["grad_pos"])
    dut.tag_rest_i.value = beat["rest"]


def drive_error(dut, beat):
    dut.e_i.value = pack_errors(beat["e"])
    dut.etag_valid_i.value = beat["valid"]
    dut.etag_hold_i.value = beat["hold"]
    dut.etag_phase_i.value = beat["phase"]
    dut.etag_grad_pos_i.value = pack_positions(beat["grad_pos"])


def drive_config(dut, cfg):
    dut.freeze_i.value = cfg["freeze"]
    dut.leak_en_i.value = cfg["leak_en"]
    dut.leak_shift_i.value = cfg["leak_shift"]
    dut.step_acq_i.value = cfg["step_acq"]
    dut.step_trk_i.value = cfg["step_trk"]
    dut.sup_state_i.value = cfg["sup_state"]
    dut.rcfg_rest_i.value = cfg["rest"]
    dut.act_restart_i.value = cfg["restart"]
    dut.act_rebuild_i.value = cfg["rebuild"]
    dut.act_rebuild_r_i.value = cfg["rebuild_r"]
    dut.act_recenter_i.value = cfg["recenter"]
    dut.act_recenter_up_i.value = cfg["recenter_up"]
    dut.load_req_i.value = cfg["load"]
    dut.load_set_i.value = pack_tap_set(*cfg["load_set"])


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    p = uint(dut.build_p_o)
    g = uint(dut.build_g_o)
    idle = idle_beat(p, g)
    dut.rst_n.value = 0
    drive_window(dut, idle)
    drive_error(dut, idle)
    drive_config(dut, idle_config())
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("build P=%d G=%d", p, g)
    return p, g


async def run(dut, seed, cycles, mode, reset_at=None):
    rng = random.Random(seed)
    p, g = await start(dut)
    stim = Stimulus(rng, p, g, dict(BASE, **mode), len(dut.rcfg_rest_i))
    model = Model(p, g)
    idle = idle_beat(p, g)
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        bank = unpack_tap_set(uint(dut.bank_o))
        dist_taps, dist_phase, dist_slip = unpack_dist(uint(dut.dist_o))
        expected = tap_view(model.state)
        assert bank == expected, f"cycle {cycle}: bank_o differs from the model"
        assert (dist_taps, dist_phase) == model.dist, f"cycle {cycle}: dist_o differs from the model"
        assert dist_slip == model.dist_slip, \
            f"cycle {cycle}: dist_o slip {dist_slip}, expected {model.dist_slip}"
        if dist_slip != SLIP_NONE:
            model.count(f"dist_slip{dist_slip}")

        in_reset = reset_at is not None and reset_at <= cycle < reset_at + 3
        dut.rst_n.value = 0 if in_reset else 1
        if in_reset:
            model.resets.add(cycle)
            beat = dict(idle)
        else:
            beat = stim.beat()
        model.windows[cycle] = beat
        cfg = stim.config(cycle)
        if in_reset:
            cfg.update(restart=0, load=0, rebuild=0, recenter=0)
        model.cfg[cycle] = cfg

        drive_window(dut, beat)
        # Upstream tags are reset too, so a beat that met a reset arrives invalid
        error_beat = model.windows.get(cycle - ERROR_AFTER_WINDOW, idle)
        if model.reset_between(cycle - ERROR_AFTER_WINDOW, cycle):
            error_beat = idle
        drive_error(dut, error_beat)
        drive_config(dut, cfg)
        model.edge(cycle)
    dut._log.info("%d gradients landed, %d discarded, %d held, %d actions %s",
                  model.landed, model.discarded, model.held, len(model.actions),
                  sorted(model.counts.items()))
    return model


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def reset_value(dut):
    """Center spike and d = 0 out of reset, held with no traffic"""
    model = await run(dut, 201, 40, dict(valid_rate=0.0))
    assert model.landed == 0


@cocotb.test()
async def random_updates(dut):
    """Gradient updates under random traffic, leak off, no freeze"""
    model = await run(dut, 202, 300, dict(cfg_change=0.05, state_change=0.05))
    assert model.landed > 150


@cocotb.test()
async def step_changes(dut):
    """Step, supervisor state and configuration change every cycle"""
    model = await run(dut, 203, 300, dict(cfg_change=1.0, state_change=1.0, steps=list(range(0, 32)),
                                          leak_rate=0.3, freeze_rate=0.2))
    assert model.landed > 100


@cocotb.test()
async def leak(dut):
    """Leak on with every shift, including 0 and shifts past the accumulator width"""
    model = await run(dut, 204, 300, dict(cfg_change=0.2, leak_rate=1.0))
    assert model.landed > 150


@cocotb.test()
async def freeze(dut):
    """Freeze toggles under traffic"""
    model = await run(dut, 205, 300, dict(cfg_change=0.15, freeze_rate=0.5, leak_rate=0.3))
    assert model.landed > 50


@cocotb.test()
async def saturation(dut):
    """Small steps and edge errors drive the accumulators into both limits"""
    model = await run(dut, 206, 300, dict(steps=[0, 1, 2, 3, 4, 12], error_styles=["full", "edge"],
                                          cfg_change=0.1, leak_rate=0.2))
    assert model.landed > 150


@cocotb.test()
async def tap_load_under_traffic(dut):
    """Software loads under traffic, some inside the discard window of the last"""
    model = await run(dut, 207, 400, dict(load_rate=0.06, cfg_change=0.1))
    assert model.discarded > 30 and model.landed > 50


@cocotb.test()
async def restart_and_load(dut):
    """Restarts, loads, and both in one cycle, where restart wins"""
    model = await run(dut, 208, 800, dict(load_rate=0.04, restart_rate=0.03, both_rate=0.03,
                                          cfg_change=0.1))
    assert model.discarded > 30 and model.landed > 50


@cocotb.test()
async def gaps(dut):
    """Long input gaps hold the taps"""
    model = await run(dut, 209, 400, dict(gap_run=0.08, load_rate=0.01, cfg_change=0.1))
    assert model.landed > 50


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic returns the center spike and drops beats in flight"""
    model = await run(dut, 210, 300, dict(load_rate=0.03, cfg_change=0.1), reset_at=150)
    assert model.landed > 100


@cocotb.test()
async def rebuild_under_traffic(dut):
    """Rebuilds at every reversal point from off-center and edge X filters"""
    model = await run(dut, 211, 900, dict(rebuild_rate=0.05, load_rate=0.04, cfg_change=0.1,
                                          load_styles=["off_center", "edge", "random"]))
    counts = model.counts
    assert all(counts.get(f"rebuild_r{r}", 0) >= 2 for r in REV_POINTS), counts
    assert counts.get("negate_edge", 0) >= 1, counts
    assert model.discarded > 30 and model.landed > 50


@cocotb.test()
async def recenter_under_traffic(dut):
    """Re-centers both ways, with and without a wrap of d, and the slip on dist_o"""
    model = await run(dut, 212, 900, dict(recenter_rate=0.06, load_rate=0.01, cfg_change=0.1))
    counts = model.counts
    for name in ("recenter_up_wrap", "recenter_up_plain", "recenter_down_wrap",
                 "recenter_down_plain"):
        assert counts.get(name, 0) >= 3, counts
    assert counts.get(f"dist_slip{SLIP_SKIP}", 0) >= 3, counts
    assert counts.get(f"dist_slip{SLIP_REPEAT}", 0) >= 3, counts
    assert model.discarded > 30 and model.landed > 50


@cocotb.test()
async def actions_meet(dut):
    """Two to four actions in one cycle, and actions in cycles running, under traffic"""
    model = await run(dut, 213, 900, dict(meet_rate=0.05, restart_rate=0.01, rebuild_rate=0.01,
                                          recenter_rate=0.02, load_rate=0.01, leak_rate=0.3,
                                          cfg_change=0.2, load_styles=["off_center", "random"]))
    counts = model.counts
    assert counts.get("meet", 0) >= 20, counts
    assert counts.get("back_to_back", 0) >= 2, counts
    for name in ("restart", "load", "rebuild"):
        assert counts.get(name, 0) >= 5, counts
    assert model.discarded > 30 and model.landed > 50


@cocotb.test()
async def hold(dut):
    """Held beats, alone and in runs, write no update, and updates resume
    with the first beat after a run"""
    model = await run(dut, 214, 500, dict(hold_run=0.06, hold_rate=0.05, load_rate=0.01,
                                          cfg_change=0.1))
    assert model.held > 60 and model.landed > 60, (model.held, model.landed)
    assert model.counts.get("resume", 0) >= 10, model.counts
