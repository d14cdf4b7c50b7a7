# =============================================================================
# test_supervisor.py : supervisor tests against an independent cycle model
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from supervisor_ref import (CENTER_TAP, DEC_ONE, FILTERS, LAGS, NUM_TAPS, XX, XY, YX, YY,
                            Supervisor, normalize, off_grid_counts)

Y_W = 10
TAP_W = 10
POS_W = 6
GRAD_MAX = 8
ERRPOW_W = 28
Y_AT = 14
E_TAG_AT = 18
SEEN = 20
QAM_AT = 56
TAP_ONE = 256

CFG_RESET = {
    "win_log2": 7, "auto_en": 1, "lock_count": 3, "acq_timeout": 64,
    "lock_th": 2000000, "unlock_th": 4000000, "t_corr": 128, "t_det": 16,
    "t_walk": 12, "norm_max": 1048576, "norm_min": 8192, "pwr_min": 4096,
    "disp_lim": (100 << 24) | (94 << 16) | (84 << 8) | 77,
    "dec_lim": (48 << 8) | 32, "cr_bypass": 0,
}

# DISP_LIM bytes of a window of either format, good limit then keep limit
DISP_BYTES = {0: (0, 8), 1: (16, 24)}


def disp_limits(good_qpsk, keep_qpsk, good_16qam, keep_16qam):
    return (keep_16qam << 24) | (good_16qam << 16) | (keep_qpsk << 8) | good_qpsk


def dec_limits(good, keep):
    return (keep << 8) | good


def qam_power_width(p):
    """Bits of D_b and E_b: 2P components of doubled 8-bit levels squared."""
    return 20 + (2 * p).bit_length()


# Error to decision power of a beat, as E_b / D_b, per kind of output
GRID_RATIOS = {"on": (0.0, 1 / 300), "near": (1 / 60, 1 / 40), "off": (1 / 30, 1 / 22),
               "far": (1 / 19, 1 / 3)}
GRID_KINDS = ["on"] * 4 + ["near", "off", "far", "far", "noise", "zero", "void", "exact"]


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------

def pack_complex(values, width):
    mask = (1 << width) - 1
    word = 0
    for i, (re, im) in enumerate(values):
        word |= (((re & mask) << width) | (im & mask)) << (2 * width * i)
    return word


def pack_bank(taps, phase=0):
    flat = [taps[f][k] for f in range(FILTERS) for k in range(NUM_TAPS)]
    return (pack_complex(flat, TAP_W) << 1) | phase


def pack_positions(positions):
    word = 0
    for j, pos in enumerate(positions):
        word |= pos << (POS_W * j)
    return word


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

def clip_tap(v):
    return max(-512, min(511, v))


def make_bank(rng, kind):
    taps = [[(0, 0)] * NUM_TAPS for _ in range(FILTERS)]

    def noise(scale):
        return (rng.randint(-scale, scale), rng.randint(-scale, scale))

    if kind == "spike":
        taps[XX][CENTER_TAP] = (TAP_ONE, 0)
        taps[YY][CENTER_TAP] = (TAP_ONE, 0)
    elif kind == "random":
        for f in range(FILTERS):
            taps[f] = [noise(24) for _ in range(NUM_TAPS)]
        taps[XX][CENTER_TAP] = (rng.randint(120, 300), rng.randint(-60, 60))
        taps[YY][CENTER_TAP] = (rng.randint(120, 300), rng.randint(-60, 60))
        taps[XY][CENTER_TAP] = noise(120)
        taps[YX][CENTER_TAP] = noise(120)
    elif kind == "singular":
        # Both rows equal, so both outputs carry the same polarization
        row_x = [noise(20) for _ in range(NUM_TAPS)]
        row_y = [noise(20) for _ in range(NUM_TAPS)]
        row_x[CENTER_TAP] = (rng.randint(100, 300), rng.randint(-50, 50))
        row_y[CENTER_TAP] = noise(150)
        taps = [row_x, row_y, list(row_x), list(row_y)]
    elif kind in ("walk_down", "walk_up"):
        center = CENTER_TAP + rng.choice([1, 2, 3]) * (1 if kind == "walk_down" else -1)
        for f in range(FILTERS):
            taps[f] = [noise(8) for _ in range(NUM_TAPS)]
        taps[XX][center] = (rng.randint(150, 300), rng.randint(-40, 40))
        taps[YY][center] = (rng.randint(150, 300), rng.randint(-40, 40))
    elif kind in ("edge", "shift"):
        # Energy 3:1 on taps k and k + 1 puts 4 SX1 exactly on (2 r' + 1) SX0.
        # The light tap is orthogonal to the heavy one of its filter, so the
        # smoothed energies keep 3:1. A clean spike two taps off center puts
        # 16 |S1| on 32 S0.
        k = rng.choice([CENTER_TAP - 1, CENTER_TAP])
        heavy, light = ((100, 0), (100, 100)), ((0, 100), (0, 0))
        first, second = (heavy, light) if rng.random() < 0.5 else (light, heavy)
        if kind == "edge":
            taps[XX][k], taps[XY][k] = first
            taps[XX][k + 1], taps[XY][k + 1] = second
            taps[YX], taps[YY] = list(taps[XX]), list(taps[XY])
        else:
            center = CENTER_TAP + rng.choice([-2, 2])
            taps[XX][center] = (TAP_ONE, 0)
            taps[YY][center] = (TAP_ONE, 0)
    elif kind == "large":
        for f in range(FILTERS):
            taps[f] = [(rng.randint(-512, 511), rng.randint(-512, 511)) for _ in range(NUM_TAPS)]
    elif kind == "tiny":
        for f in range(FILTERS):
            taps[f] = [noise(6) for _ in range(NUM_TAPS)]
    elif kind == "extreme":
        for f in range(FILTERS):
            taps[f] = [(rng.choice([-512, 511]), rng.choice([-512, 511])) for _ in range(NUM_TAPS)]
    else:
        raise ValueError(kind)
    return [[(clip_tap(re), clip_tap(im)) for re, im in row] for row in taps]


class Stimulus:
    """Beats, banks and configuration over time, changed in random regimes."""

    BANKS = ["spike"] * 4 + ["random"] * 2 + ["singular", "walk_down", "walk_up", "walk_down",
                                             "walk_up", "large", "tiny", "extreme"]
    Y_KINDS = ["random"] * 3 + ["qpsk"] * 3 + ["same", "lagged", "quiet", "full"]
    ERR_KINDS = ["low"] * 4 + ["high", "mid", "max"]

    def __init__(self, rng, p, g):
        self.rng = rng
        self.p = p
        self.g = g
        self.cfg = dict(CFG_RESET, win_log2=6)
        self.bank_kind = "spike"
        self.bank = make_bank(rng, "spike")
        self.y_kind = "random"
        self.err_kind = "low"
        self.valid_rate = 0.9
        self.positions = [rng.randrange(64) for _ in range(GRAD_MAX)]
        self.los_run = 0
        self.hold_rate = 0.0
        # The decision error stimulus draws from its own generator, so the
        # other stimulus of a seed stays as it was
        self.grid_rng = random.Random(rng.getstate()[1][0])
        self.qam_w = qam_power_width(p)
        self.grid = ("on", "on")
        self.exact_ratio = (16, 16)
        self.exact_scale = 4
        self.fmt_mode = None
        self.qpsk_every = 0
        self.valid_count = 0

    def regime(self):
        rng = self.rng
        self.y_kind = rng.choice(self.Y_KINDS)
        self.err_kind = rng.choice(self.ERR_KINDS)
        self.valid_rate = rng.choice([1.0, 0.9, 0.7, 0.4])
        if rng.random() < 0.3:
            self.positions = [rng.randrange(64) for _ in range(GRAD_MAX)]
        grid_rng = self.grid_rng
        self.fmt_mode = grid_rng.choice([None, None, 1, 1, 0])
        self.qpsk_every = grid_rng.choice([0, 0, 0, 50, 130])
        self.grid = (grid_rng.choice(GRID_KINDS), grid_rng.choice(GRID_KINDS))
        self.exact_ratio = (grid_rng.randrange(1, 256), grid_rng.randrange(1, 256))

    def grid_powers(self, kind, pol):
        """D_b and E_b of one output of one beat."""
        rng = self.grid_rng
        top = (1 << self.qam_w) - 1
        if kind == "noise":
            return rng.randint(0, top), rng.randint(0, top)
        if kind == "zero":
            return 0, rng.choice([0, 0, rng.randint(1, 1 << 12)])
        if kind == "void":
            return 0, 0
        if kind == "exact":
            # 1024 E' = ratio D' exactly, whatever the shift of the window
            scale = 1 << min(self.exact_scale, self.qam_w - 11)
            return DEC_ONE * scale, self.exact_ratio[pol] * scale
        low, high = GRID_RATIOS[kind]
        dec = rng.randint(top >> 6, top >> 2)
        return dec, min(top, int(dec * rng.uniform(low, high)))

    def change_bank(self):
        self.bank_kind = self.rng.choice(self.BANKS)
        self.bank = make_bank(self.rng, self.bank_kind)

    def change_config(self):
        rng = self.rng
        cfg = self.cfg
        cfg["win_log2"] = rng.choice([0, 3, 5, 6, 6, 6, 7])
        cfg["auto_en"] = int(rng.random() < 0.85)
        cfg["lock_count"] = rng.choice([0, 1, 2, 3])
        cfg["acq_timeout"] = rng.choice([0, 1, 3, 5, 8, 64])
        cfg["lock_th"] = rng.choice([2000000, 1000000, 6000000])
        cfg["unlock_th"] = rng.choice([4000000, 3000000, 8000000])
        cfg["t_corr"] = rng.choice([128, 64, 200, 255, 0])
        cfg["t_det"] = rng.choice([16, 4, 64, 255, 0])
        cfg["t_walk"] = rng.choice([12, 24, 16, 48, 0])
        cfg["norm_max"] = rng.choice([1048576, 300000, (1 << 28) - 1])
        cfg["norm_min"] = rng.choice([8192, 50000, 0])
        cfg["pwr_min"] = rng.choice([4096, 100, 1 << 20])
        cfg["disp_lim"] = rng.choice([CFG_RESET["disp_lim"]] * 4 + [
            disp_limits(64, 72, 80, 90), disp_limits(255, 255, 255, 255), disp_limits(0, 0, 0, 0),
            rng.getrandbits(32)])
        cfg["dec_lim"] = self.grid_rng.choice([CFG_RESET["dec_lim"]] * 3 + [
            dec_limits(20, 30), dec_limits(255, 255), dec_limits(0, 0), dec_limits(60, 40),
            self.grid_rng.getrandbits(16)])
        cfg["cr_bypass"] = int(self.grid_rng.random() < 0.15)

    def beat(self):
        rng = self.rng
        p = self.p
        valid = rng.random() < self.valid_rate

        def sym(scale):
            return (rng.randint(-scale, scale - 1), rng.randint(-scale, scale - 1))

        def qpsk():
            return (rng.choice((-212, 212)) + rng.randint(-24, 24),
                    rng.choice((-212, 212)) + rng.randint(-24, 24))

        kind = self.y_kind
        if kind == "qpsk":
            yx = [qpsk() for _ in range(p)]
            yy = [qpsk() for _ in range(p)]
        elif kind == "quiet":
            yx = [sym(2) for _ in range(p)]
            yy = [sym(2) for _ in range(p)]
        elif kind == "full":
            yx = [sym(512) for _ in range(p)]
            yy = [sym(512) for _ in range(p)]
        else:
            yx = [sym(300) for _ in range(p)]
            if kind == "same":
                yy = list(yx)
            elif kind == "lagged":
                yy = [yx[max(0, n - 1)] for n in range(p)]
            else:
                yy = [sym(300) for _ in range(p)]

        err = {"low": (0, 3000000), "high": (5000000, 9000000), "mid": (1000000, 6000000),
               "max": ((1 << ERRPOW_W) - 4096, (1 << ERRPOW_W) - 1)}[self.err_kind]
        powers = [self.grid_powers(self.grid[pol], pol) for pol in range(2)]
        fmt = self.fmt_mode
        if valid:
            self.valid_count += 1
            if fmt == 1 and self.qpsk_every and self.valid_count % self.qpsk_every == 0:
                fmt = 0
        return {
            "fmt": fmt,
            "dec": [d for d, _ in powers],
            "err": [e for _, e in powers],
            "valid": valid,
            "yx": yx,
            "yy": yy,
            "pos": list(self.positions),
            "err_pow": rng.randint(*err),
            "hold": valid and self.los_run > 0 or (valid and rng.random() < self.hold_rate),
            "los": valid and self.los_run > 0,
        }


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.p = int(dut.build_p_o.value)
        self.g = int(dut.build_g_o.value)
        self.qam = bool(int(dut.build_qam_o.value))
        self.rng = random.Random(seed)
        self.stim = Stimulus(self.rng, self.p, self.g)
        self.model = Supervisor(self.p, self.g, self.qam)
        self.beats = {}
        self.t = 0
        self.counts = {}
        self.last_sw = -10
        self.last_load = -10
        # Software pulses of the current cycle, written one cycle before
        self.pulses = (0, 0)
        self.outputs = None

    def idle_inputs(self):
        dut = self.dut
        dut.load_cmd_i.value = 0
        dut.restart_cmd_i.value = 0
        dut.y_valid_i.value = 0
        dut.e_valid_i.value = 0
        dut.e_hold_i.value = 0
        dut.e_los_i.value = 0
        dut.y_i.value = 0
        dut.y_grad_pos_i.value = 0
        dut.err_pow_i.value = 0
        dut.tag_rest_i.value = 0
        dut.rcfg_rest_i.value = 0
        dut.qam_valid_i.value = 0
        for name in ("qam_dec_x_i", "qam_dec_y_i", "qam_err_x_i", "qam_err_y_i"):
            getattr(dut, name).value = 0
        dut.tap_bank_i.value = pack_bank(self.stim.bank)
        self.drive_config()

    def drive_config(self):
        dut = self.dut
        for name, value in self.stim.cfg.items():
            getattr(dut, name + "_i").value = value

    def place_threshold(self):
        """Set one threshold exactly on the metric of the window that just closed."""
        m = self.model.evaluation["metrics"]
        cfg = self.stim.cfg
        cfg.update(self.base_cfg)
        rng = self.rng
        step = rng.choice([-1, 0, 0, 1])
        choices = [
            ("lock_th", m["e"] + step), ("unlock_th", m["e"] + step),
            ("norm_max", m["nrm"] + step), ("norm_min", m["nrm"] + step),
            ("pwr_min", min(m["px_mean"], m["py_mean"]) + step),
        ]
        if m["nrm_sq"] and (256 * m["det_mag"]) % m["nrm_sq"] == 0:
            choices.append(("t_det", 256 * m["det_mag"] // m["nrm_sq"] + step))
        if m["corr_pow"] and (256 * m["corr_mag"]) % m["corr_pow"] == 0:
            choices.append(("t_corr", 256 * m["corr_mag"] // m["corr_pow"] + step))
        if m["s0"] and (16 * abs(m["s1"])) % m["s0"] == 0:
            choices.append(("t_walk", 16 * abs(m["s1"]) // m["s0"] + step))
        for shift in DISP_BYTES[m["qam"]]:
            limit = max(0, min(255, m["disp"] + step))
            choices.append(("disp_lim", (cfg["disp_lim"] & ~(0xFF << shift)) | (limit << shift)))
        if m["qam_all"]:
            for shift in (0, 8):
                limit = max(0, min(255, grid_limit(m["grid"]) + step))
                choices.append(("dec_lim", (cfg["dec_lim"] & ~(0xFF << shift)) | (limit << shift)))
        limits = {"t_det": 255, "t_corr": 255, "t_walk": 255, "norm_max": (1 << 28) - 1,
                  "norm_min": (1 << 28) - 1}
        name, value = rng.choice(choices)
        value = max(0, min(limits.get(name, (1 << 32) - 1), value))
        cfg[name] = value
        self.note("boundary " + name)

    def note(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def note_decision(self, decision):
        """Decisions that the decision error test settles, and windows it skips."""
        m, c, lock = decision["metrics"], decision["conditions"], decision["lock"]
        state = "track" if lock else "acquire"
        rest_good = not (c["quiet"] or c["singular"] or c["mixed"] or c["diverged"]
                         or c["walked"]) and min(m["e"], 0xFFFFFFFF) < self.model.cfg_last["lock_th"]
        rest_bad = c["quiet"] or min(m["e"], 0xFFFFFFFF) >= self.model.cfg_last["unlock_th"]
        if c["off_grid_keep"] and lock and not rest_bad and not c["mixed"]:
            self.note("off_grid_keep decides track")
        elif c["off_grid"] and lock and not rest_bad:
            self.note("off_grid decides track")
        if c["off_grid_keep"] and not lock and rest_good:
            self.note("off_grid_keep decides acquire")
        elif c["off_grid"] and not lock and rest_good:
            self.note("off_grid decides acquire")
        if m["qam"] and not m["qam_all"] and off_grid_counts(m["grid"], 0):
            self.note("window with a qpsk beat not tested")
        if c["bypassed"] and m["qam_all"] and off_grid_counts(m["grid"], CFG_RESET["dec_lim"] & 0xFF):
            self.note("window not tested with carrier recovery bypassed")
        for pol in range(2):
            e, d = m["grid"][pol]
            if m["qam_all"] and off_grid_counts([(e, d)], (self.model.cfg_last["dec_lim"]) & 0xFF):
                self.note(f"off grid {'xy'[pol]} {state}")
            if m["qam_all"] and d == 0:
                self.note("window with D = 0")

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.beats = {}
        self.pulses = (0, 0)

    def pick_pulses(self, rate, t):
        """Software load and restart of cycle t, never in consecutive cycles, as the bus spaces them."""
        rng = self.rng
        model = self.model
        if rate > 0:
            # Aim some pulses at the cycles where they meet a decision or an action
            if model.pending is not None:
                rate = 0.12
            elif model.evaluation is not None and t == model.evaluation["close"] + 44:
                rate = 0.05
            elif model.evaluation is not None and t == model.evaluation["close"] + 1:
                rate = 0.02
        load = t - self.last_load > 1 and rng.random() < rate
        sw = t - self.last_sw > 1 and rng.random() < rate * 0.6
        if load:
            self.last_load = t
        if sw:
            self.last_sw = t
        return int(load), int(sw)

    async def cycle(self, pulse_rate=1.0 / 2500, boundary=False, force=None):
        dut = self.dut
        rng = self.rng
        stim = self.stim
        t = self.t

        # New beat at the ports in cycle t, seen by the unit from t + 14
        self.beats[t] = stim.beat()
        if stim.los_run > 0 and self.beats[t]["valid"]:
            stim.los_run -= 1
        self.beats.pop(t - QAM_AT - 1, None)

        y_beat = self.beats.get(t - Y_AT)
        e_beat = self.beats.get(t - E_TAG_AT)
        seen = self.beats.get(t - SEEN)
        qam_beat = self.beats.get(t - QAM_AT)

        if y_beat is not None:
            dut.y_valid_i.value = int(y_beat["valid"])
            dut.y_i.value = pack_complex(y_beat["yx"] + y_beat["yy"], Y_W)
            dut.y_grad_pos_i.value = pack_positions(y_beat["pos"])
        else:
            dut.y_valid_i.value = 0
        dut.e_valid_i.value = int(e_beat is not None and e_beat["valid"])
        dut.e_hold_i.value = int(e_beat is not None and e_beat["hold"])
        dut.e_los_i.value = int(e_beat is not None and e_beat["los"])
        dut.err_pow_i.value = seen["err_pow"] if seen is not None else rng.getrandbits(ERRPOW_W)
        tag_rest = rng.getrandbits(4)
        if y_beat is not None and y_beat["fmt"] is not None:
            tag_rest = (tag_rest & ~2) | (y_beat["fmt"] << 1)
        dut.tag_rest_i.value = tag_rest
        if y_beat is not None:
            y_beat["qam"] = (tag_rest >> 1) & 1

        # 16QAM beat sums of the SNR estimate, noise between the beats
        grid_rng = stim.grid_rng
        qam_valid = qam_beat is not None and qam_beat["valid"]
        dut.qam_valid_i.value = int(qam_valid and self.qam)
        for pol, name in enumerate("xy"):
            top = (1 << stim.qam_w) - 1
            dec = qam_beat["dec"][pol] if qam_valid else grid_rng.randint(0, top)
            err = qam_beat["err"][pol] if qam_valid else grid_rng.randint(0, top)
            getattr(dut, f"qam_dec_{name}_i").value = dec
            getattr(dut, f"qam_err_{name}_i").value = err

        if pulse_rate > 0:
            if rng.random() < 0.002:
                stim.change_config()
            if rng.random() < 0.003:
                stim.regime()
            if rng.random() < 0.004:
                stim.change_bank()
        self.drive_config()
        dut.tap_bank_i.value = pack_bank(stim.bank, rng.getrandbits(1))

        # The unit acts on a command one cycle after its write, so the pulses
        # of this cycle were written in the cycle before
        load, sw = self.pulses

        seen_beat = seen if (seen is not None and seen["valid"]) else None
        decisions = self.model.decisions
        good_before = self.model.good
        expect = self.model.step(t, seen_beat, stim.bank, load, sw, dict(stim.cfg))
        if self.model.decisions != decisions:
            self.note_decision(self.model.last_decision)
        if boundary and self.model.evaluation is not None and self.model.evaluation["close"] == t:
            self.place_threshold()
        await Timer(1, "ns")
        self.check(expect)

        # Command written in this cycle, with the model as it enters the next
        if force is None:
            self.pulses = self.pick_pulses(pulse_rate, t + 1)
        else:
            self.pulses = force
            self.last_load = t + 1 if force[0] else self.last_load
            self.last_sw = t + 1 if force[1] else self.last_sw
        dut.load_cmd_i.value = self.pulses[0]
        dut.restart_cmd_i.value = self.pulses[1]

        if expect["state"] >= 2 and (load or sw):
            self.note("action meets software")
        if expect["good"]:
            self.note("good count shown")
        elif good_before > 0 and (load or sw or expect["state"] >= 2):
            self.note("good count masked by action")
        for name in ("restart", "rebuild", "recenter"):
            if expect["act"][name]:
                self.note(name)
        if expect["act"]["rebuild"]:
            self.note(f"rebuild {stim.bank_kind} r {expect['act']['rebuild_r']}")
        if expect["events"] & 1:
            self.note("lock gained")
        if expect["events"] & 2:
            self.note("lock lost")
            if seen is not None and seen["valid"] and seen["los"]:
                self.note("lock lost to loss of signal")

        await FallingEdge(dut.clk)
        self.t += 1

    def check(self, expect):
        dut = self.dut
        act = expect["act"]
        got = {
            "restart": int(dut.act_restart_o.value),
            "rebuild": int(dut.act_rebuild_o.value),
            "rebuild_r": int(dut.act_rebuild_r_o.value),
            "recenter": int(dut.act_recenter_o.value),
            "recenter_up": int(dut.act_recenter_up_o.value),
            "state": int(dut.sup_state_o.value),
            "good": int(dut.sup_good_o.value),
            "lock": int(dut.lock_o.value),
            "events": int(dut.events_o.value),
            "sup_err": int(dut.sup_err_o.value),
        }
        self.outputs = got
        want = {
            "restart": int(act["restart"]),
            "rebuild": int(act["rebuild"]),
            "rebuild_r": act["rebuild_r"],
            "recenter": int(act["recenter"]),
            "recenter_up": int(act["recenter_up"]),
            "state": expect["state"],
            "good": int(expect["good"]),
            "lock": int(expect["lock"]),
            "events": expect["events"],
            "sup_err": expect["sup_err"],
        }
        assert got == want, f"cycle {self.t}: got {got}, expected {want}"


def grid_limit(grid):
    """The limit on which the ratio test of an output turns, 1024 E' / D' rounded down."""
    pol = max(range(2), key=lambda i: grid[i][0] * (grid[1 - i][1] or 1))
    e_s, d_s = normalize(list(grid[pol]))
    return DEC_ONE * e_s // d_s if d_s else 255


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, "ns").start())
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def test_reset_values(dut):
    """Out of reset the unit acquires, with no action and no event."""
    bench = await start(dut, 1)
    for _ in range(40):
        await bench.cycle(pulse_rate=0)


@cocotb.test()
async def test_spike_locks(dut):
    """A clean center-spike bank with low error locks after LOCK_COUNT windows."""
    bench = await start(dut, 2)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=2, acq_timeout=0)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    for _ in range(700):
        await bench.cycle(pulse_rate=0)
    assert bench.counts.get("lock gained", 0) >= 1, bench.counts
    assert bench.counts.get("good count shown", 0) >= 1, bench.counts


@cocotb.test()
async def test_good_count_actions(dut):
    """The good count shown beside the state is cleared by a load and by a
    restart written while it is not 0, and again counts good windows after."""
    bench = await start(dut, 8)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=3, acq_timeout=0)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    for command in [(1, 0), (0, 1), (1, 0)]:
        for _ in range(400):
            if bench.model.good > 0:
                break
            await bench.cycle(pulse_rate=0)
        assert bench.model.good > 0, bench.counts
        for _ in range(bench.rng.randrange(1, 30)):
            await bench.cycle(pulse_rate=0)
        await bench.cycle(pulse_rate=0, force=command)
        for _ in range(3):
            await bench.cycle(pulse_rate=0)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("good count masked by action", 0) >= 3, bench.counts


@cocotb.test()
async def test_recoveries(dut):
    """Each bank class in turn drives its own recovery."""
    bench = await start(dut, 3)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=1, acq_timeout=0)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    for kind in ["spike", "singular", "spike", "walk_down", "walk_up", "large", "tiny", "spike"]:
        stim.bank_kind = kind
        stim.bank = make_bank(bench.rng, kind)
        for _ in range(260):
            await bench.cycle(pulse_rate=0)
    for name in ("restart", "rebuild", "recenter", "lock gained"):
        assert bench.counts.get(name, 0) >= 1, bench.counts


@cocotb.test()
async def test_boundaries(dut):
    """Thresholds placed on, just under and just over each metric, and exact centroids."""
    bench = await start(dut, 5)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=1, acq_timeout=0)
    stim.y_kind, stim.err_kind, stim.valid_rate = "random", "low", 1.0
    bench.base_cfg = dict(stim.cfg)
    kinds = ["spike", "edge", "shift", "random", "edge", "singular"]
    for block in range(48):
        stim.bank_kind = kinds[block % len(kinds)]
        stim.bank = make_bank(bench.rng, stim.bank_kind)
        stim.y_kind = bench.rng.choice(["random", "qpsk", "qpsk", "same", "lagged"])
        stim.err_kind = bench.rng.choice(["low", "mid"])
        for _ in range(150):
            await bench.cycle(pulse_rate=0, boundary=True)
    dut._log.info("counts %s", bench.counts)
    for name in ("rebuild edge r 13", "rebuild edge r 15", "recenter", "lock gained"):
        assert bench.counts.get(name, 0) >= 1, bench.counts


@cocotb.test()
async def test_random(dut):
    """Random beats, banks, configuration, gaps, loads and restarts, with a reset inside."""
    bench = await start(dut, 4)
    decisions = 0
    for block in range(3):
        for _ in range(8000):
            await bench.cycle()
        decisions += bench.model.decisions
        await bench.reset(cycles=2)
    # The random blocks gain lock only now and then, so a settled tail on a
    # fresh stimulus gains lock on a low error and loses it on a high one
    stim = Stimulus(bench.rng, bench.p, bench.g)
    stim.cfg.update(lock_count=1, acq_timeout=0)
    stim.y_kind, stim.valid_rate = "qpsk", 1.0
    bench.stim = stim
    for err_kind in ("low", "high"):
        stim.err_kind = err_kind
        for _ in range(700):
            await bench.cycle(pulse_rate=0)
    dut._log.info("counts %s decisions %d", bench.counts, decisions)
    for name in ("restart", "rebuild", "recenter", "lock gained", "lock lost"):
        assert bench.counts.get(name, 0) >= 1, bench.counts


@cocotb.test()
async def test_loss_of_signal(dut):
    """Runs of beats with loss of signal under lock, in acquisition and across
    decisions, held beats without the loss in between, which are counted, and
    a short timeout that must not fire."""
    bench = await start(dut, 7)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=1, acq_timeout=1)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    for block in range(24):
        stim.hold_rate = bench.rng.choice([0.0, 0.0, 0.02, 0.2])
        stim.valid_rate = bench.rng.choice([1.0, 1.0, 0.7])
        for _ in range(bench.rng.randrange(90, 400)):
            await bench.cycle(pulse_rate=0)
        stim.los_run = bench.rng.choice([1, 2, 5, 40, 300])
        for _ in range(stim.los_run + SEEN + 2):
            await bench.cycle(pulse_rate=0)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("lock lost to loss of signal", 0) >= 4, bench.counts
    assert bench.counts.get("lock gained", 0) >= 8, bench.counts
    assert bench.counts.get("restart", 0) == 0, bench.counts


# -----------------------------------------------------------------------------
# Normalizer rounding
# -----------------------------------------------------------------------------

class ScaledStimulus(Stimulus):
    """Y polarization a 1/64 copy of X, of either sign, with a little noise."""

    sign = 1

    def beat(self):
        beat = super().beat()
        rng = self.rng
        beat["valid"] = True
        beat["yy"] = [(self.sign * re // 64 + rng.randint(-1, 1),
                       self.sign * im // 64 + rng.randint(-1, 1)) for re, im in beat["yx"]]
        return beat


def corr_magnitude(sums, real_sign):
    px, py, corr = sums[1], sums[2], sums[3]
    values = []
    for lag in LAGS:
        values += [real_sign * int(corr[lag].real), int(corr[lag].imag)]
    shifted = normalize(values + [px, py])
    return max(shifted[2 * i] ** 2 + shifted[2 * i + 1] ** 2 for i in range(len(LAGS)))


@cocotb.test()
async def test_corr_rounding(dut):
    """T_CORR placed where the singular test turns on how a negative correlation sum is rounded."""
    bench = await start(dut, 6)
    stim = ScaledStimulus(bench.rng, bench.p, bench.g)
    bench.stim = stim
    stim.cfg.update(win_log2=6, lock_count=1, acq_timeout=0, t_walk=0, t_det=0, pwr_min=0)
    stim.y_kind = "random"

    # With every real part negated the floor of the normalizer moves the
    # magnitude by about 2|C'| + 1. A threshold between the two values makes
    # the rebuild decision depend on that rounding.
    placed = 0
    for _ in range(1600):
        await bench.cycle(pulse_rate=0)
        model = bench.model
        if model.evaluation is None or model.evaluation["close"] != bench.t - 1:
            continue

        # A positive real sum keeps the test clear and a negative one trips it
        stim.sign = -stim.sign
        power = model.evaluation["metrics"]["corr_pow"]
        magnitudes = [corr_magnitude(model.sums, sign) for sign in (1, -1)]
        between = [t for t in range(256)
                   if (256 * magnitudes[0] > t * power) != (256 * magnitudes[1] > t * power)]
        if between:
            stim.cfg["t_corr"] = bench.rng.choice(between)
            placed += 1
            bench.note("rounding boundary")
    dut._log.info("counts %s", bench.counts)
    assert placed >= 4, bench.counts
    assert bench.counts.get("rebuild", 0) >= 2, bench.counts


# -----------------------------------------------------------------------------
# Decision error of 16QAM windows
# -----------------------------------------------------------------------------

async def grid_bench(dut, seed, **cfg):
    bench = await start(dut, seed)
    stim = bench.stim
    stim.cfg.update(win_log2=6, lock_count=1, acq_timeout=0)
    stim.cfg.update(cfg)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    stim.fmt_mode = 1
    stim.grid = ("on", "on")
    return bench


async def run_grid(bench, grid, cycles, valid_rate=1.0):
    bench.stim.grid = grid
    bench.stim.valid_rate = valid_rate
    for _ in range(cycles):
        await bench.cycle(pulse_rate=0)


@cocotb.test()
async def test_grid_outputs(dut):
    """A 16QAM window off the grid at X or at Y: lock is not gained between
    the two limits, kept in TRACK between them, and lost beyond DEC_KEEP."""
    bench = await grid_bench(dut, 11)
    if not bench.qam:
        return
    for pol in range(2):
        def at(kind):
            return (kind, "on") if pol == 0 else ("on", kind)
        await run_grid(bench, ("on", "on"), 500)
        assert bench.model.lock, "lock on the grid"
        await run_grid(bench, at("off"), 400)
        assert bench.model.lock, "lock kept between the limits"
        await run_grid(bench, at("far"), 300)
        assert not bench.model.lock, "lock lost beyond DEC_KEEP"
        await run_grid(bench, at("off"), 400, valid_rate=0.8)
        assert not bench.model.lock, "no lock between the limits"
        await run_grid(bench, at("near"), 300)
        assert bench.model.lock, "lock gained below DEC_GOOD"
    dut._log.info("counts %s", bench.counts)
    for name in ("off grid x acquire", "off grid y acquire", "off grid x track", "off grid y track",
                 "off_grid decides acquire", "off_grid decides track",
                 "off_grid_keep decides track", "lock lost"):
        assert bench.counts.get(name, 0) >= 1, (name, bench.counts)


@cocotb.test()
async def test_grid_limits(dut):
    """DEC_GOOD and DEC_KEEP on, one under and one over the ratio of windows
    whose 1024 E' is an exact multiple of D', at both outputs and several
    shifts, and placed on the ratio of random windows."""
    bench = await grid_bench(dut, 12)
    if not bench.qam:
        return
    stim = bench.stim
    rng = bench.rng
    for block in range(36):
        ratio = rng.randrange(2, 255)
        pol = block % 2
        stim.exact_ratio = (ratio, 1) if pol == 0 else (1, ratio)
        stim.exact_scale = rng.choice([0, 3, 6, 9, 12])
        good = ratio + (block // 2) % 3 - 1
        keep = ratio + (block // 6) % 3 - 1
        stim.cfg["dec_lim"] = dec_limits(good, keep)
        await run_grid(bench, ("exact", "exact"), 220)
    bench.base_cfg = dict(stim.cfg)
    for block in range(16):
        stim.grid = (rng.choice(["near", "off", "far", "on"]), rng.choice(["near", "off", "on"]))
        for _ in range(150):
            await bench.cycle(pulse_rate=0, boundary=True)
    dut._log.info("counts %s", bench.counts)
    for name in ("off_grid decides acquire", "off_grid_keep decides track", "lock gained",
                 "boundary dec_lim"):
        assert bench.counts.get(name, 0) >= 1, (name, bench.counts)


@cocotb.test()
async def test_grid_qpsk_beat(dut):
    """A window with one QPSK beat among 16QAM beats is not tested, so lock
    is gained and kept far off the grid, and a window of 16QAM beats alone
    then loses it."""
    bench = await grid_bench(dut, 13)
    if not bench.qam:
        return
    stim = bench.stim
    stim.qpsk_every = 60
    await run_grid(bench, ("far", "far"), 1200)
    assert bench.counts.get("lock gained", 0) >= 1, bench.counts
    stim.qpsk_every = 0
    await run_grid(bench, ("far", "far"), 400)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("window with a qpsk beat not tested", 0) >= 2, bench.counts
    assert bench.counts.get("lock lost", 0) >= 1, bench.counts


@cocotb.test()
async def test_grid_abort(dut):
    """Tap loads and software restarts abort windows whose beats are far off
    the grid. Their beats still in flight belong to the aborted window, so
    the next window, on the grid, gains lock."""
    bench = await grid_bench(dut, 14)
    if not bench.qam:
        return
    stim = bench.stim
    rng = bench.rng
    gained = 0
    for block in range(12):
        await run_grid(bench, ("far", "far") if block % 2 else ("far", "on"), rng.randrange(40, 90))
        # Beats from 7 cycles before the command takes effect on belong to the
        # next window. The command is written in the last of them.
        await run_grid(bench, ("on", "on"), 6)
        await bench.cycle(pulse_rate=0, force=(1, 0) if block % 3 else (0, 1))
        before = bench.counts.get("lock gained", 0)
        await run_grid(bench, ("on", "on"), 200)
        gained += bench.counts.get("lock gained", 0) > before
    dut._log.info("counts %s", bench.counts)
    assert gained >= 10, bench.counts


@cocotb.test()
async def test_grid_loss_of_signal(dut):
    """A loss of signal clears a window far off the grid, and the window after
    it, on the grid, gains lock. Loss of signal under lock in a window far off
    the grid drops lock without an action."""
    bench = await grid_bench(dut, 15)
    if not bench.qam:
        return
    stim = bench.stim
    rng = bench.rng
    for block in range(10):
        await run_grid(bench, ("far", "on") if block % 2 else ("on", "far"), rng.randrange(30, 100))
        stim.los_run = rng.choice([1, 3, 20])
        await run_grid(bench, ("on", "on"), stim.los_run + SEEN + 2)
        await run_grid(bench, ("on", "on"), 250)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("lock lost to loss of signal", 0) >= 2, bench.counts
    assert bench.counts.get("lock gained", 0) >= 8, bench.counts
    assert bench.counts.get("restart", 0) == 0, bench.counts


@cocotb.test()
async def test_grid_zero_decision(dut):
    """Windows with D = 0: off the grid when E > 0, on it when E = 0 too."""
    bench = await grid_bench(dut, 16)
    if not bench.qam:
        return
    for _ in range(3):
        await run_grid(bench, ("on", "on"), 400)
        await run_grid(bench, ("void", "void"), 300)
        assert bench.model.lock, "lock kept with D = 0 and E = 0"
        await run_grid(bench, ("zero", "on"), 500)
        await run_grid(bench, ("on", "zero"), 500)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("window with D = 0", 0) >= 4, bench.counts
    assert bench.counts.get("lock lost", 0) >= 1, bench.counts


@cocotb.test()
async def test_grid_bypass(dut):
    """CR_BYPASS of cycle t_bN + 61 turns the test off: far off the grid, lock
    is gained and kept while the carrier recovery is bypassed, and CR_BYPASS
    toggled near the decisions takes effect from its own cycle."""
    bench = await grid_bench(dut, 17)
    if not bench.qam:
        return
    stim = bench.stim
    rng = bench.rng
    stim.cfg["cr_bypass"] = 1
    await run_grid(bench, ("far", "far"), 600)
    assert bench.model.lock, "lock gained with the test off"
    stim.cfg["cr_bypass"] = 0
    await run_grid(bench, ("far", "on"), 300)
    assert not bench.model.lock, "lock lost with the test on"
    stim.grid = ("far", "far")
    for _ in range(3000):
        evaluation = bench.model.evaluation
        if evaluation is not None and bench.t - evaluation["close"] in range(38, 46):
            stim.cfg["cr_bypass"] = rng.getrandbits(1)
        await bench.cycle(pulse_rate=0)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("window not tested with carrier recovery bypassed", 0) >= 4, bench.counts
    assert bench.counts.get("lock gained", 0) >= 2, bench.counts


@cocotb.test()
async def test_decision_meets_action(dut):
    """A tap load or software restart in the cycle of a decision that would
    gain lock aborts it, so the block stays in ACQUIRE, and the next window
    gains lock. The same in TRACK leaves lock cleared by the action."""
    bench = await grid_bench(dut, 18)
    stim = bench.stim
    stim.fmt_mode = None
    for block in range(12):
        force = (1, 0) if block % 3 else (0, 1)
        want_lock = block % 2 == 1
        placed = False
        for _ in range(400):
            evaluation = bench.model.evaluation
            # The command is written one cycle before the decision it meets
            due = evaluation is not None and bench.t + 1 == evaluation["close"] + 44
            if (due and not placed and bench.model.lock == want_lock
                    and bench.t + 1 - max(bench.last_load, bench.last_sw) > 1):
                placed = True
                bench.note("decision met by an action in " + ("track" if bench.model.lock else "acquire"))
                await bench.cycle(pulse_rate=0, force=force)
                await bench.cycle(pulse_rate=0)
                assert not bench.model.lock, "no TRACK from a decision in the cycle of an action"
                await run_grid(bench, stim.grid, 2)
                break
            else:
                await bench.cycle(pulse_rate=0)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts.get("decision met by an action in acquire", 0) >= 3, bench.counts
    assert bench.counts.get("decision met by an action in track", 0) >= 3, bench.counts
    assert bench.counts.get("lock gained", 0) >= 6, bench.counts


@cocotb.test()
async def test_window_length_change(dut):
    """WIN_LOG2 lowered and raised in mid-window: the window keeps the length
    it opened with and the next one takes the new value, also after an abort.
    Lowering from 7 to 6 after 100 beats leaves a window already past the new
    length, which still closes after 128 beats, and its E and means use W = 7."""
    bench = await grid_bench(dut, 19, win_log2=7)
    stim = bench.stim
    stim.fmt_mode = None
    # (opened with, changed to, beats before the change, aborted)
    cases = [(7, 6, 40, False), (6, 7, 40, False), (7, 6, 100, False), (6, 7, 20, True),
             (7, 6, 100, True), (6, 7, 60, False), (7, 6, 120, False), (6, 7, 40, True)]
    lengths = []
    for opened, changed, beats, aborted in cases:
        stim.cfg["win_log2"] = opened
        # Let a window open with this length, then change it in mid-window
        for _ in range(1000):
            if bench.model.count == 1 and bench.model.win_log2 == opened:
                break
            await bench.cycle(pulse_rate=0)
        assert bench.model.win_log2 == opened, "window opened"
        await run_grid(bench, stim.grid, beats - 1)
        assert bench.model.count == beats, (bench.model.count, beats)
        stim.cfg["win_log2"] = changed
        changed_at = bench.t
        if aborted:
            await bench.cycle(pulse_rate=0, force=(1, 0))
        for _ in range(1000):
            evaluation = bench.model.evaluation
            if evaluation is not None and evaluation["close"] > changed_at:
                break
            await bench.cycle(pulse_rate=0)
        evaluation = bench.model.evaluation
        lengths.append((opened, changed, beats, aborted, evaluation["length"]))
        # Through the decision of that window, compared every cycle
        await run_grid(bench, stim.grid, 60)
    dut._log.info("window lengths (opened with, changed to, beats before, aborted, closed at) %s",
                  lengths)
    # The model closes each window at its own length, and the outputs match it
    # every cycle. These check that the cases arose.
    for opened, changed, beats, aborted, length in lengths:
        assert length == 1 << (changed if aborted else opened), lengths
    assert bench.counts.get("lock gained", 0) >= 2, bench.counts


# -----------------------------------------------------------------------------
# Re-center during acquisition
# -----------------------------------------------------------------------------

# STATUS states and event bits
STATE_ACQUIRE, STATE_TRACK, STATE_RECENTER = 0, 1, 3
EVENT_LOCK_GAINED, EVENT_RECENTER = 1 << 0, 1 << 3

# After a tap write in cycle a the next window starts with the beat of cycle
# a - 7, and a decision takes effect 65 cycles after the last beat
WRITE_LEAD = 7
DECISION_AT = 65


def spike_bank(offset):
    """Unit spikes on XX and YY, offset taps from the center."""
    taps = [[(0, 0)] * NUM_TAPS for _ in range(FILTERS)]
    taps[XX][CENTER_TAP + offset] = (TAP_ONE, 0)
    taps[YY][CENTER_TAP + offset] = (TAP_ONE, 0)
    return taps


def decided_at(action, windows, win_log2):
    """Cycle in which the decision of the given window after an action takes
    effect, with a valid beat in every cycle."""
    return action - WRITE_LEAD + windows * (1 << win_log2) - 1 + DECISION_AT


def recenter_trace(action, lock_count, good_before, walk_up, win_log2):
    """Outputs from the cycle after a restart, when good_before good windows
    are followed by one good walked window and then by good windows."""
    recenter = decided_at(action, good_before + 1, win_log2)
    count = good_before + 1
    need = max(1, lock_count)
    gained = recenter if count >= need else decided_at(recenter, need - count, win_log2)
    end = max(gained, decided_at(recenter, 1, win_log2)) + 2
    counted = [decided_at(action, j, win_log2) for j in range(1, good_before + 1)]

    trace = {}
    for t in range(action + 1, end + 1):
        lock = t >= gained
        if t == recenter:
            state = STATE_RECENTER
        else:
            state = STATE_TRACK if lock else STATE_ACQUIRE

        # The count is kept through the re-center, masked in its cycle and
        # cleared on entering TRACK
        good = not lock and t != recenter and (t > recenter or any(d <= t for d in counted))

        events = 0
        if t == gained:
            events |= EVENT_LOCK_GAINED
        if t == recenter:
            events |= EVENT_RECENTER
        trace[t] = {
            "restart": 0,
            "rebuild": 0,
            "recenter": int(t == recenter),
            "recenter_up": int(t == recenter and walk_up),
            "state": state,
            "good": int(good),
            "lock": int(lock),
            "events": events,
        }
    return trace, recenter


async def recenter_in_acquire(bench, lock_count, good_before, walk_up):
    """Restart, then good windows of a centered bank with one good window of
    a bank walked by one tap. Every output is compared with the trace of
    section 6.8, and the conditions of each window with the stimulus meant."""
    win_log2 = 6
    stim = bench.stim
    stim.cfg.update(win_log2=win_log2, lock_count=lock_count, acq_timeout=0, auto_en=1)
    stim.y_kind, stim.err_kind, stim.valid_rate = "qpsk", "low", 1.0
    stim.fmt_mode = 0
    stim.bank = spike_bank(0)
    await bench.reset()
    for _ in range(30):
        await bench.cycle(pulse_rate=0)

    await bench.cycle(pulse_rate=0, force=(0, 1))
    action = bench.t
    await bench.cycle(pulse_rate=0)
    assert bench.outputs["restart"] == 1, ("software restart", bench.outputs)
    trace, recenter = recenter_trace(action, lock_count, good_before, walk_up, win_log2)
    walk_from = decided_at(action, good_before, win_log2)
    walked_bank = spike_bank(-1 if walk_up else 1)

    windows = []
    decisions = bench.model.decisions
    for t in sorted(trace):
        assert bench.t == t
        stim.bank = walked_bank if walk_from <= t <= recenter else spike_bank(0)
        await bench.cycle(pulse_rate=0)

        if bench.model.decisions != decisions:
            decisions = bench.model.decisions
            conditions = bench.model.last_decision["conditions"]
            windows.append((t, conditions["good"], conditions["walked"]))
        got = {name: bench.outputs[name] for name in trace[t]}
        assert got == trace[t], (f"lock count {lock_count}, good count {good_before}, cycle {t} "
                                 f"(re-center in {recenter}): got {got}, expected {trace[t]}")

    want = [(recenter - 1, True, True) if t == recenter - 1 else (t, True, False) for t, _, _ in windows]
    assert windows == want, ("stimulus", windows)
    bench.note(f"re-center at good count {good_before + 1} of {lock_count}")


@cocotb.test()
async def test_recenter_gains_lock(dut):
    """A good walked window in ACQUIRE at a good count of LOCK_COUNT - 1
    re-centers and gains lock in one decision, and the state is TRACK after
    the re-center, without a restart."""
    bench = await start(dut, 21)
    for lock_count, walk_up in [(3, False), (2, True), (1, False), (4, True)]:
        await recenter_in_acquire(bench, lock_count, lock_count - 1, walk_up)
    dut._log.info("counts %s", bench.counts)


@cocotb.test()
async def test_recenter_keeps_count(dut):
    """A good walked window in ACQUIRE at a lower good count re-centers and
    keeps the count with its own window added, so lock is gained LOCK_COUNT
    good windows after the restart, the walked one included."""
    bench = await start(dut, 22)
    for lock_count, good_before, walk_up in [(3, 0, False), (3, 1, True), (4, 1, False), (4, 2, True)]:
        await recenter_in_acquire(bench, lock_count, good_before, walk_up)
    dut._log.info("counts %s", bench.counts)
