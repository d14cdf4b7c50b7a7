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

# Cycle offsets from the window of a beat (t + 9) to its error (t + 18), to the
# cycle its taps were applied in the butterfly (t + 8) and to its write (t + 23)
ERROR_AFTER_WINDOW = 9
FILTERED_AFTER_WINDOW = -1
WRITE_AFTER_WINDOW = 14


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


def apply_gradient(state, grad, cfg):
    acc_re, acc_im, phase = state
    step = cfg["step_trk"] if cfg["sup_state"] == SUP_TRACK else cfg["step_acq"]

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


class Model:
    """Tap set as seen on bank_o, advanced once per clock edge."""

    def __init__(self, p, g):
        self.p = p
        self.g = g
        self.state = spike()
        self.dist = tap_view(self.state)
        self.windows = {}
        self.cfg = {}
        self.actions = set()
        self.resets = set()
        self.landed = 0
        self.discarded = 0

    def reset_between(self, first, last):
        return any(first <= c <= last for c in self.resets)

    def edge(self, cycle):
        """Apply the clock edge that ends this cycle."""
        self.dist = tap_view(self.state)
        if cycle in self.resets:
            self.state = spike()
            self.dist = tap_view(self.state)
            return
        act = self.cfg[cycle]["action"]
        if act is not None:
            self.actions.add(cycle)
            self.state = spike() if act == "restart" else loaded(self.cfg[cycle]["load_set"])
            return
        window_cycle = cycle - WRITE_AFTER_WINDOW
        beat = self.windows.get(window_cycle)
        if beat is None or not beat["valid"]:
            return
        if self.reset_between(window_cycle, cycle):
            return
        # A beat filtered before an action ended is stale: the action's taps
        # reach the butterfly from the cycle after the action.
        filtered = window_cycle + FILTERED_AFTER_WINDOW
        if any(filtered <= a <= cycle and not self.reset_between(a + 1, cycle)
               for a in self.actions):
            self.discarded += 1
            return
        if self.cfg[cycle]["freeze"]:
            return
        self.state = apply_gradient(self.state, gradient(beat, self.p, self.g), self.cfg[cycle])
        self.landed += 1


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
    load_rate=0.0, restart_rate=0.0, both_rate=0.0,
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
        self.last_action = -10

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
        sample_style = rng.choice(mode["sample_styles"])
        error_style = rng.choice(mode["error_styles"])
        window = [[self.sample(sample_style) for _ in range(2 * p + HIST)] for _ in range(4)]
        return dict(
            valid=valid,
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
        out = dict(cfg, action=None, restart=0, load=0, load_set=None, rest=rng.getrandbits(self.rest_width))
        if cycle - self.last_action > 1:
            restart = rng.random() < mode["restart_rate"]
            load = rng.random() < mode["load_rate"]
            if rng.random() < mode["both_rate"]:
                restart = load = True
            if load:
                taps = [[(rng.randint(-512, 511), rng.randint(-512, 511)) for _ in range(NUM_TAPS)]
                        for _ in range(FILTERS)]
                out["load_set"] = (taps, rng.randrange(2))
                out["load"] = 1
                out["action"] = "load"
            if restart:
                out["restart"] = 1
                out["action"] = "restart"
            if restart or load:
                self.last_action = cycle
        if out["load_set"] is None:
            out["load_set"] = ([[(0, 0)] * NUM_TAPS for _ in range(FILTERS)], 0)
        return out


def idle_config():
    empty = ([[(0, 0)] * NUM_TAPS for _ in range(FILTERS)], 0)
    return dict(freeze=0, leak_en=0, leak_shift=0, step_acq=8, step_trk=11, sup_state=0,
                action=None, restart=0, load=0, load_set=empty, rest=0)


def idle_beat(p, g):
    return dict(valid=0, phase=0, grad_pos=[0] * GRAD_MAX,
                window=[[0] * (2 * p + HIST) for _ in range(4)],
                e=[[(0, 0)] * g for _ in range(2)], rest=0)


def drive_window(dut, beat):
    dut.window_i.value = pack_window(beat["window"])
    dut.wtag_valid_i.value = beat["valid"]
    dut.wtag_phase_i.value = beat["phase"]
    dut.wtag_grad_pos_i.value = pack_positions(beat["grad_pos"])
    dut.tag_rest_i.value = beat["rest"]


def drive_error(dut, beat):
    dut.e_i.value = pack_errors(beat["e"])
    dut.etag_valid_i.value = beat["valid"]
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
    dut.restart_req_i.value = cfg["restart"]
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
        dist = unpack_tap_set(uint(dut.dist_o))
        expected = tap_view(model.state)
        assert bank == expected, f"cycle {cycle}: bank_o differs from the model"
        assert dist == model.dist, f"cycle {cycle}: dist_o differs from the model"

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
            cfg.update(action=None, restart=0, load=0)
        model.cfg[cycle] = cfg

        drive_window(dut, beat)
        # Upstream tags are reset too, so a beat that met a reset arrives invalid
        error_beat = model.windows.get(cycle - ERROR_AFTER_WINDOW, idle)
        if model.reset_between(cycle - ERROR_AFTER_WINDOW, cycle):
            error_beat = idle
        drive_error(dut, error_beat)
        drive_config(dut, cfg)
        model.edge(cycle)
    dut._log.info("%d gradients landed, %d discarded, %d actions",
                  model.landed, model.discarded, len(model.actions))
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
    model = await run(dut, 208, 400, dict(load_rate=0.04, restart_rate=0.03, both_rate=0.03,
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
